// Formal environment of the capture control, with the freeze network and a queue.
module fv_capture_ctrl
  import skr_pkg::*;
  import skr_detect_pkg::*;
(
    input logic       i_clk,
    input logic       i_flush,       // at any clock, as a stop would give it
    input logic       i_other_req,   // requests of the other units
    input logic       i_pair_valid,
    input cand_mask_t i_flags,
    input logic       i_pop
);

  localparam int unsigned QUEUE_DEPTH = 64;
  localparam int unsigned QUEUE_ROOM = 8;
  localparam int unsigned COUNT_W = $clog2(QUEUE_DEPTH + 1);

  logic rst_n_r = 1'b0;

  always_ff @(posedge i_clk) rst_n_r <= 1'b1;

  // FREEZE NETWORK
  logic freeze_any_r;
  logic freeze_r;
  logic freeze_req;

  always_ff @(posedge i_clk) begin
    if (!rst_n_r) begin
      freeze_any_r <= 1'b0;
      freeze_r     <= 1'b0;
    end else begin
      freeze_any_r <= freeze_req || i_other_req;
      freeze_r     <= freeze_any_r;
    end
  end

  // WINDOW
  // Flags of the pair at the first flag position change only when the window shifts.
  logic shift;
  cand_mask_t flags_r;

  assign shift = !freeze_r && i_pair_valid;

  // The flush clears the comparator flags and the queue, but not the freeze network.
  always_ff @(posedge i_clk) begin
    if (!rst_n_r || i_flush) flags_r <= '0;
    else if (shift) flags_r <= i_flags;
  end

  // QUEUE
  logic [COUNT_W-1:0] count_r;
  logic [COUNT_W-1:0] count_nxt;
  logic room_low_r;
  logic space;
  logic pop;
  logic write;

  assign space = (count_r != COUNT_W'(QUEUE_DEPTH));
  assign pop = i_pop && (count_r != '0);
  assign count_nxt = count_r + COUNT_W'(write) - COUNT_W'(pop);

  always_ff @(posedge i_clk) begin
    if (!rst_n_r || i_flush) begin
      count_r    <= '0;
      room_low_r <= 1'b0;
    end else begin
      count_r    <= count_nxt;
      room_low_r <= (count_nxt > COUNT_W'(QUEUE_DEPTH - QUEUE_ROOM));
    end
  end

  // DESIGN
  cand_mask_t pend;
  cand_mask_t sel;
  logic flags_held;

  skr_capture_ctrl #(
      .FLAGGED(FREEZE_LAT)
  ) u_ctrl (
      .i_clk           (i_clk),
      .i_rst_n         (rst_n_r),
      .i_flush         (i_flush),
      .i_freeze        (freeze_r),
      .i_shift         (shift),
      .i_flags         (flags_r),
      .i_queue_space   (space),
      .i_queue_room_low(room_low_r),
      .o_pend          (pend),
      .o_sel           (sel),
      .o_write         (write),
      .o_flags_held    (flags_held),
      .o_freeze_req    (freeze_req)
  );

  // PROPERTIES
  always_ff @(posedge i_clk) begin
    if (rst_n_r) begin
      if (shift) assert ((pend & ~(write ? sel : '0)) == '0);
      assert (!write || space);
      assert (count_r <= COUNT_W'(QUEUE_DEPTH));
    end
  end

endmodule
