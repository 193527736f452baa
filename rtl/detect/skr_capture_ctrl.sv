// Flag pipeline, capture order and freeze request of the detector window.
module skr_capture_ctrl
  import skr_pkg::*;
  import skr_detect_pkg::*;
#(
    parameter int unsigned FLAGGED = FREEZE_LAT  // flag registers ahead of capture
) (
    input  logic       i_clk,
    input  logic       i_rst_n,
    input  logic       i_flush,
    input  logic       i_freeze,
    input  logic       i_shift,
    input  cand_mask_t i_flags,           // pair that just left the comparator array
    input  logic       i_queue_space,
    input  logic       i_queue_room_low,
    output cand_mask_t o_pend,            // pair at capture, not yet written
    output cand_mask_t o_sel,
    output logic       o_write,
    output logic       o_flags_held,
    output logic       o_freeze_req
);

  localparam int unsigned REACH_W = $clog2(FLAGGED + 2);

  // FLAGS
  cand_mask_t flag_r[FLAGGED];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      for (int pos = 0; pos < FLAGGED; pos++) flag_r[pos] <= '0;
    end else if (i_shift) begin
      flag_r[0] <= i_flags;
      for (int pos = 1; pos < FLAGGED; pos++) flag_r[pos] <= flag_r[pos-1];
    end
  end

  always_comb begin
    o_flags_held = 1'b0;
    for (int pos = 0; pos < FLAGGED; pos++) o_flags_held |= (flag_r[pos] != '0);
  end

  // CAPTURE ORDER
  // Capture is not held by the freeze. It writes one snapshot per clock, lowest bit first,
  // while the freeze holds the window still.
  cand_mask_t pend_r;
  cand_mask_t pend_left;
  cand_mask_t pend_nxt;

  assign o_sel = pend_r & (~pend_r + 1'b1);
  assign o_write = (pend_r != '0) && i_queue_space;
  assign pend_left = o_write ? (pend_r & ~o_sel) : pend_r;
  assign pend_nxt = i_shift ? flag_r[FLAGGED-1] : pend_left;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) pend_r <= '0;
    else pend_r <= pend_nxt;
  end

  assign o_pend = pend_r;

  // FREEZE REQUEST
  // A pair with two or more flags must not leave capture. A request made now holds the
  // window from FREEZE_LAT + 1 clocks on, and the window can move once in every clock that
  // neither the present freeze nor an earlier request of ours holds, so a flagged pair is
  // watched from as many positions ahead.
  logic req_r;
  logic req_prev_r;
  logic req_nxt;
  logic [REACH_W-1:0] reach;
  logic [FLAGGED+1:0] multi;  // index: positions ahead of capture

  function automatic logic two_or_more(input cand_mask_t mask);
    return (mask & (mask - 1'b1)) != '0;
  endfunction

  assign reach = REACH_W'(!i_freeze) + REACH_W'(!req_prev_r) + REACH_W'(!req_r);

  always_comb begin
    multi[0] = two_or_more(pend_r);
    for (int ahead = 1; ahead <= FLAGGED; ahead++) begin
      multi[ahead] = (reach >= REACH_W'(ahead)) && two_or_more(flag_r[FLAGGED-ahead]);
    end
    multi[FLAGGED+1] = (reach >= REACH_W'(FLAGGED + 1)) && two_or_more(i_flags);
  end

  assign req_nxt = (multi != '0) || i_queue_room_low;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      req_r      <= 1'b0;
      req_prev_r <= 1'b0;
    end else begin
      req_r      <= req_nxt;
      req_prev_r <= req_r;
    end
  end

  assign o_freeze_req = req_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  initial begin
    assert (FLAGGED == FREEZE_LAT)
    else $error("skr_capture_ctrl: the flags must lead capture by the freeze latency");
  end

  a_no_lost_candidate :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush) i_shift |-> (pend_left == '0))
  else $error("skr_capture_ctrl: candidate left the capture position unwritten");

  a_one_capture :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
      !i_shift |-> ((pend_r & ~pend_nxt) == (o_write ? o_sel : '0)))
  else $error("skr_capture_ctrl: more than one capture in a clock");

  a_capture_onehot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush) $onehot0(o_sel))
  else $error("skr_capture_ctrl: capture select not one-hot");

  a_shift_only_unfrozen :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush) i_shift |-> !i_freeze)
  else $error("skr_capture_ctrl: window moved while frozen");

  a_request_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush) !$isunknown(req_r))
  else $error("skr_capture_ctrl: unknown freeze request");
`endif

endmodule
