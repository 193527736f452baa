// Ring writer with registered ports toward the merge and the write arbiter.
module skr_ring_writer
  import skr_pkg::*;
#(
    parameter  bit          DESC_EN    = 1'b1,
    parameter  int unsigned MAX_BURSTS = 16,    // record bursts waiting for a response
    localparam int unsigned INDEX_W    = 16,
    localparam int unsigned DROP_W     = 32
) (
    input  logic                   i_clk,
    input  logic                   i_rst_n,
    // slots, asked for by the merge in the clock after each pick
    input  logic                   i_slot_req,
    output logic                   o_slot_grant,
    // records of the taken slots, in slot order, from the copy buffer
    input  logic                   i_rec_valid,
    output logic                   o_rec_take,
    input  logic                   i_beat_valid,
    output logic                   o_beat_ready,
    input  logic  [AXI_DATA_W-1:0] i_beat_data,
    input  addr_t                  i_ring_base,
    input  logic  [   INDEX_W-1:0] i_ring_size,
    input  logic                   i_ring_clear,
    input  logic  [   INDEX_W-1:0] i_rd_index,
    input  logic                   i_stop,
    input  logic                   i_stop_rewind,
    output logic  [   INDEX_W-1:0] o_wr_index,
    output logic  [   INDEX_W-1:0] o_issued_index,
    output logic                   o_idle,
    output logic                   o_visible,
    output logic                   o_drop_full,
    output logic                   o_wr_error,
    output logic  [    DROP_W-1:0] o_drop_error_count,
    output logic                   o_drop_error_valid,
    // bursts to the write arbiter
    output logic                   o_aw_valid,
    input  logic                   i_aw_ready,
    output addr_t                  o_aw_addr,
    output logic  [ AXI_LEN_W-1:0] o_aw_len,
    output logic                   o_w_valid,
    input  logic                   i_w_ready,
    output logic  [AXI_DATA_W-1:0] o_w_data,
    output logic  [AXI_STRB_W-1:0] o_w_strb,
    output logic                   o_w_last,
    input  logic                   i_b_valid,
    input  logic                   i_b_error
);

  typedef struct packed {
    logic [AXI_DATA_W-1:0] data;
    logic [AXI_STRB_W-1:0] strb;
    logic                  last;
  } w_word_t;

  // WRITER
  logic    slot_grant;
  logic    rec_take;
  logic    core_idle;
  logic    w_valid;
  logic    w_ready;
  w_word_t w_word;

  skr_ring_writer_core #(
      .DESC_EN   (DESC_EN),
      .MAX_BURSTS(MAX_BURSTS)
  ) u_core (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_slot_req        (i_slot_req),
      .o_slot_grant      (slot_grant),
      .i_rec_valid       (i_rec_valid),
      .o_rec_take        (rec_take),
      .i_beat_valid      (i_beat_valid),
      .o_beat_ready      (o_beat_ready),
      .i_beat_data       (i_beat_data),
      .i_ring_base       (i_ring_base),
      .i_ring_size       (i_ring_size),
      .i_ring_clear      (i_ring_clear),
      .i_rd_index        (i_rd_index),
      .i_stop            (i_stop),
      .i_stop_rewind     (i_stop_rewind),
      .o_wr_index        (o_wr_index),
      .o_issued_index    (o_issued_index),
      .o_idle            (core_idle),
      .o_visible         (o_visible),
      .o_drop_full       (o_drop_full),
      .o_wr_error        (o_wr_error),
      .o_drop_error_count(o_drop_error_count),
      .o_drop_error_valid(o_drop_error_valid),
      .o_aw_valid        (o_aw_valid),
      .i_aw_ready        (i_aw_ready),
      .o_aw_addr         (o_aw_addr),
      .o_aw_len          (o_aw_len),
      .o_w_valid         (w_valid),
      .i_w_ready         (w_ready),
      .o_w_data          (w_word.data),
      .o_w_strb          (w_word.strb),
      .o_w_last          (w_word.last),
      .i_b_valid         (i_b_valid),
      .i_b_error         (i_b_error)
  );

  // SLOT AND TAKE REGISTERS
  // The grant answers the request of the clock before. The take reaches the merge a
  // clock late, which is safe because a take puts the record's first burst on AW and
  // the next take waits for that burst to leave.
  logic grant_r;
  logic take_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      grant_r <= 1'b0;
      take_r  <= 1'b0;
    end else begin
      grant_r <= i_slot_req && slot_grant;
      take_r  <= rec_take;
    end
  end

  assign o_slot_grant = grant_r;
  assign o_rec_take   = take_r;

  // W SLICE
  // Beats enter the slice only for a burst whose address the arbiter has taken, so
  // the beats on W never run ahead of their burst.
  localparam int unsigned OPEN_W = $clog2(MAX_BURSTS + 1);

  logic    [OPEN_W-1:0] open_r;  // bursts with an address and beats still owed
  logic                 slice_ready;
  logic                 burst_open;
  logic                 aw_taken;
  logic                 burst_end;
  w_word_t              w_out;

  assign aw_taken   = o_aw_valid && i_aw_ready;
  assign burst_end  = w_valid && w_ready && w_word.last;
  assign burst_open = (open_r != '0);
  assign w_ready    = slice_ready && burst_open;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) open_r <= '0;
    else open_r <= open_r + OPEN_W'(aw_taken) - OPEN_W'(burst_end);
  end

  skr_skid #(
      .WIDTH($bits(w_word_t))
  ) u_w (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_flush(1'b0),
      .i_valid(w_valid && burst_open),
      .o_ready(slice_ready),
      .i_data (w_word),
      .o_valid(o_w_valid),
      .i_ready(i_w_ready),
      .o_data (w_out)
  );

  assign o_w_data = w_out.data;
  assign o_w_strb = w_out.strb;
  assign o_w_last = w_out.last;
  assign o_idle   = core_idle && !o_w_valid;

  // ASSERTIONS
`ifndef SYNTHESIS
  a_take_spacing :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) rec_take |=> !rec_take)
  else $error("skr_ring_writer: records taken in two clocks in a row");
`endif

endmodule
