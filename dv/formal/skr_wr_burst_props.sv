// Length, last beat and 4 KB rule of one writer's bursts, seen at its AW and W ports.
module skr_wr_burst_props
  import skr_pkg::*;
#(
    parameter int unsigned LEAD        = 4,             // bursts one channel may run ahead
    parameter int unsigned COVER_BEATS = AXI_MAX_BEATS  // longest burst the writer makes
) (
    input logic                  i_clk,
    input logic                  i_rst_n,
    input logic                  i_aw_valid,
    input logic                  i_aw_ready,
    input addr_t                 i_aw_addr,
    input logic  [AXI_LEN_W-1:0] i_aw_len,
    input logic                  i_w_valid,
    input logic                  i_w_ready,
    input logic                  i_w_last
);

  localparam int unsigned LEAD_W = $clog2(LEAD + 1) + 1;
  localparam int unsigned BEATS_W = AXI_LEN_W + 1;

  typedef logic signed [LEAD_W-1:0] lead_t;
  typedef logic [BEATS_W-1:0] beats_t;

  // LENGTHS AHEAD
  // Lengths of the bursts that one channel has finished and the other has not yet
  // reached. A positive lead counts addresses taken ahead of W, a negative one W
  // bursts sent ahead of their address.
  lead_t             lead_r;
  lead_t             lead;
  beats_t [LEAD-1:0] lens_r;
  beats_t [LEAD-1:0] lens;
  beats_t            beat_r;  // beats sent of the W burst in progress
  logic              aw_take;
  logic              w_take;
  logic              w_end;
  beats_t            aw_beats;
  beats_t            w_beats;
  logic              head_known;  // the length of the W burst in progress is known
  beats_t            head;

  assign aw_take  = i_aw_valid && i_aw_ready;
  assign w_take   = i_w_valid && i_w_ready;
  assign w_end    = w_take && i_w_last;
  assign aw_beats = BEATS_W'(i_aw_len) + 1'b1;
  assign w_beats  = beat_r + 1'b1;

  assign head_known = (lead_r > 0) || ((lead_r == 0) && aw_take);
  assign head = (lead_r > 0) ? lens_r[0] : aw_beats;

  function automatic beats_t [LEAD-1:0] shift_out(input beats_t [LEAD-1:0] list);
    beats_t [LEAD-1:0] rest;
    rest = '0;
    for (int k = 0; k + 1 < LEAD; k++) rest[k] = list[k+1];
    return rest;
  endfunction

  always_comb begin
    lens = lens_r;
    lead = lead_r;
    if (aw_take) begin
      if (lead < 0) lens = shift_out(lens);
      else if (lead < lead_t'(LEAD)) lens[lead] = aw_beats;
      lead = lead + 1'b1;
    end
    if (w_end) begin
      if (lead > 0) lens = shift_out(lens);
      else if (-lead < lead_t'(LEAD)) lens[-lead] = w_beats;
      lead = lead - 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      lead_r <= '0;
      lens_r <= '0;
      beat_r <= '0;
    end else begin
      lead_r <= lead;
      lens_r <= lens;
      if (w_end) beat_r <= '0;
      else if (w_take) beat_r <= w_beats;
    end
  end

  // CHECKS
  logic len_ok;
  logic page_ok;
  logic beats_ok;
  logic last_ok;
  logic match_ok;
  logic lead_ok;

  assign len_ok   = !i_aw_valid || (32'(i_aw_len) < AXI_MAX_BEATS);
  assign page_ok  = !i_aw_valid || (32'(i_aw_addr[11:4]) + 32'(i_aw_len) < PAGE_BEATS);
  assign beats_ok = !w_take || (32'(beat_r) < AXI_MAX_BEATS);
  assign last_ok  = !(w_take && head_known) || ((beat_r < head) && (i_w_last == (w_beats == head)));
  assign match_ok = !(aw_take && (lead_r < 0)) || (aw_beats == lens_r[0]);
  assign lead_ok  = (lead_r <= lead_t'(LEAD)) && (lead_r >= -lead_t'(LEAD));

`ifdef FORMAL
  always_ff @(posedge i_clk) begin
    if (i_rst_n) begin
      assert (len_ok);
      assert (page_ok);
      assert (beats_ok);
      assert (last_ok);
      assert (match_ok);
      assert (lead_ok);
      cover (aw_take && (aw_beats == beats_t'(COVER_BEATS)));
      cover (aw_take && (lead_r < 0));
      cover (aw_take && (32'(i_aw_addr[11:4]) + 32'(i_aw_len) == PAGE_BEATS - 1));
    end
  end
`else
  a_burst_len :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) len_ok)
  else $error("skr_wr_burst_props: burst longer than 16 beats");

  a_burst_page :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) page_ok)
  else $error("skr_wr_burst_props: burst crosses 4 KB");

  a_burst_beats :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) beats_ok)
  else $error("skr_wr_burst_props: more than 16 beats before WLAST");

  a_burst_last :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) last_ok)
  else $error("skr_wr_burst_props: WLAST not on the last beat of its burst");

  a_burst_match :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) match_ok)
  else $error("skr_wr_burst_props: W burst sent ahead differs from its length");

  a_burst_lead :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) lead_ok)
  else $error("skr_wr_burst_props: one channel ran too far ahead of the other");
`endif

endmodule
