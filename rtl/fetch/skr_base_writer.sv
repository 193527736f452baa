// Base writer: even rows and columns of G3 in the stripe interior, to the next octave's base.
module skr_base_writer
  import skr_pkg::*;
#(
    parameter int unsigned BEAT_DEPTH = 32,  // buffered beats
    parameter int unsigned ROW_DEPTH  = 8    // buffered row starts
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_enable,  // this pass writes a base, static during a pass
    input addr_t i_base_addr,
    input logic [23:0] i_base_pitch,
    input logic i_stop,
    input logic i_freeze,
    input logic i_g_valid,
    // Only lane 0 of G3 and the position fields are used.
    /* verilator lint_off UNUSEDSIGNAL */
    input gauss_pair_t i_g,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic o_freeze_req,
    output logic o_idle,
    output logic o_wr_error,
    // bursts to the write arbiter
    output logic o_aw_valid,
    input logic i_aw_ready,
    output addr_t o_aw_addr,
    output logic [AXI_LEN_W-1:0] o_aw_len,
    output logic o_w_valid,
    input logic i_w_ready,
    output logic [AXI_DATA_W-1:0] o_w_data,
    output logic [AXI_STRB_W-1:0] o_w_strb,
    output logic o_w_last,
    input logic i_b_valid,
    input logic i_b_error
);

  localparam int unsigned SCALE = 3;  // the base of the next octave is G3
  localparam int unsigned PIXELS_PER_BEAT = BEAT_BYTES / 2;
  localparam int unsigned SLOT_W = $clog2(PIXELS_PER_BEAT);
  localparam int unsigned SEG_BEATS_W = 6;  // a row segment holds at most 32 beats
  localparam int unsigned BEAT_W = AXI_DATA_W + AXI_STRB_W;
  localparam int unsigned ROW_W_BITS = AXI_ADDR_W + SEG_BEATS_W;
  localparam int unsigned LEN_FIFO_DEPTH = 4;
  localparam int unsigned LEN_W = BURST_BEATS_W;
  localparam int unsigned PAGE_W = AXI_ADDR_W - 12;
  localparam int unsigned BEAT_CNT_W = $clog2(BEAT_DEPTH + 1);
  localparam int unsigned ROW_CNT_W = $clog2(ROW_DEPTH + 1);
  localparam int unsigned OUTSTANDING_W = 8;
  localparam int unsigned FREEZE_MARGIN = FREEZE_LAT + 2;
  localparam int unsigned SPLIT = 20;

  typedef logic [SEG_BEATS_W-1:0] seg_beats_t;

  // INPUT STAGE
  // The stream is registered first, so that no input port drives the address sums.
  logic sample_valid_r;
  logic sample_sos_r;
  dim_t sample_x0_r;
  dim_t sample_xe_r;
  row_t sample_row_r;
  col_t sample_col_r;
  pix_t sample_pix_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) sample_valid_r <= 1'b0;
    else sample_valid_r <= i_g_valid && !i_freeze && i_enable && !i_stop;
  end

  always_ff @(posedge i_clk) begin
    if (i_g_valid && !i_freeze) begin
      sample_sos_r <= i_g.sos;
      sample_x0_r  <= i_g.x0;
      sample_xe_r  <= i_g.xe;
      sample_row_r <= i_g.row;
      sample_col_r <= i_g.col;
      sample_pix_r <= i_g.g[SCALE][0];
    end
  end

  // SAMPLE SELECTION
  logic take;
  logic interior;
  logic [SLOT_W-1:0] slot;
  logic beat_done;
  logic row_first;
  logic even_row;
  logic interior_col;
  logic row_last_pair;

  assign take = sample_valid_r && !i_stop;
  assign even_row = !sample_row_r[0] && !sample_row_r[ROW_W-1];
  assign interior_col = (sample_col_r >= col_t'(sample_x0_r)) &&
      (sample_col_r < col_t'(sample_xe_r));
  assign interior = even_row && interior_col;
  assign slot = sample_col_r[SLOT_W:1];
  assign row_last_pair = (sample_col_r == col_t'(sample_xe_r) - col_t'(2));
  assign beat_done = (slot == SLOT_W'(PIXELS_PER_BEAT - 1)) || row_last_pair;
  assign row_first = (sample_col_r == col_t'(sample_x0_r));

  // BEAT PACKING
  logic [AXI_DATA_W-1:0] pack_data_r;
  logic [AXI_STRB_W-1:0] pack_strb_r;
  logic [AXI_DATA_W-1:0] beat_data;
  logic [AXI_STRB_W-1:0] beat_strb;
  logic                  beat_push;

  always_comb begin
    beat_data = pack_data_r;
    beat_strb = pack_strb_r;
    beat_data[PIX_W*slot+:PIX_W] = sample_pix_r;
    beat_strb[2*slot+:2] = 2'b11;
  end

  assign beat_push = take && interior && beat_done;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pack_strb_r <= '0;
    end else if (i_stop) begin
      pack_strb_r <= '0;
    end else if (take && interior) begin
      pack_strb_r <= beat_done ? '0 : beat_strb;
    end
  end

  always_ff @(posedge i_clk) begin
    if (take && interior) pack_data_r <= beat_data;
  end

  // ROW STARTS
  // A row segment starts at base + y pitch + x0 bytes, with y and x0 / 2 in the next octave.
  addr_t                      row_addr_r;
  addr_t                      row_addr_next;
  addr_t                      step_r;
  logic       [          1:0] x0_add_r;  // clocks left until x0 is added
  logic       [      SPLIT:0] low_sum_r;
  seg_beats_t                 seg_beats_r;
  logic                       row_push;
  logic                       row_full;
  logic       [ROW_CNT_W-1:0] row_count;

  assign row_push = take && interior && row_first;

  // Sums are formed over two clocks, split at bit SPLIT, because a 40-bit add does
  // not fit one clock. The stripe start adds x0 first, and each row then adds the
  // pitch. Row starts are always more than two clocks apart.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) x0_add_r <= '0;
    else if (take && sample_sos_r) x0_add_r <= 2'd2;
    else if (x0_add_r != '0) x0_add_r <= x0_add_r - 1'b1;
  end

  always_ff @(posedge i_clk) begin
    if (take && sample_sos_r) step_r <= addr_t'(sample_x0_r);
    else if (x0_add_r == 2'd1) step_r <= addr_t'(i_base_pitch);
    low_sum_r <= {1'b0, row_addr_r[SPLIT-1:0]} + {1'b0, step_r[SPLIT-1:0]};
  end

  assign row_addr_next = {
    row_addr_r[AXI_ADDR_W-1:SPLIT] + step_r[AXI_ADDR_W-1:SPLIT] +
        (AXI_ADDR_W - SPLIT)'(low_sum_r[SPLIT]),
    low_sum_r[SPLIT-1:0]
  };

  always_ff @(posedge i_clk) begin
    if (take && sample_sos_r) begin
      row_addr_r  <= i_base_addr;
      seg_beats_r <= seg_beats_t'((sample_xe_r - sample_x0_r + dim_t'(BEAT_BYTES - 1)) >> 4);
    end else if (x0_add_r == 2'd1 || row_push) begin
      row_addr_r <= row_addr_next;
    end
  end

  // BUFFERS
  logic                  beat_pop;
  logic                  beat_empty;
  logic                  beat_full;
  logic [    BEAT_W-1:0] beat_head;
  logic [BEAT_CNT_W-1:0] beat_count;
  logic                  row_pop;
  logic                  row_empty;
  logic [ROW_W_BITS-1:0] row_head;

  skr_fifo #(
      .DEPTH(BEAT_DEPTH),
      .WIDTH(BEAT_W)
  ) u_beats (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_flush(1'b0),
      .i_push (beat_push),
      .i_data ({beat_strb, beat_data}),
      .o_full (beat_full),
      .i_pop  (beat_pop),
      .o_data (beat_head),
      .o_empty(beat_empty),
      .o_count(beat_count)
  );

  skr_fifo #(
      .DEPTH(ROW_DEPTH),
      .WIDTH(ROW_W_BITS)
  ) u_rows (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_flush(1'b0),
      .i_push (row_push),
      .i_data ({seg_beats_r, row_addr_r}),
      .o_full (row_full),
      .i_pop  (row_pop || (i_stop && !row_empty)),
      .o_data (row_head),
      .o_empty(row_empty),
      .o_count(row_count)
  );

  // FREEZE REQUEST
  logic freeze_req_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) freeze_req_r <= 1'b0;
    else
      freeze_req_r <= (beat_count >= BEAT_CNT_W'(BEAT_DEPTH - FREEZE_MARGIN)) ||
          (row_count >= ROW_CNT_W'(ROW_DEPTH - FREEZE_MARGIN));
  end

  assign o_freeze_req = freeze_req_r;

  // BURSTS
  logic                           row_active_r;
  logic       [       PAGE_W-1:0] page_r;
  page_beat_t                     page_beat_r;
  seg_beats_t                     beats_left_r;
  logic       [   BEAT_CNT_W-1:0] ready_beats_r;  // buffered beats not yet given to a burst
  logic       [        LEN_W-1:0] len;
  logic       [              8:0] beat_sum;
  logic                           issue;
  logic                           row_done;
  logic                           aw_valid_r;
  addr_t                          aw_addr_r;
  logic       [    AXI_LEN_W-1:0] aw_len_r;
  logic                           len_full;
  logic                           len_empty;
  logic       [        LEN_W-1:0] len_head;
  logic       [OUTSTANDING_W-1:0] outstanding_r;
  addr_t                          row_start;

  assign row_start = row_head[AXI_ADDR_W-1:0];
  assign row_pop = !row_active_r && !row_empty && !i_stop;

  assign len = burst_beats(page_beat_r, BEATS_LEFT_W'(beats_left_r));
  assign beat_sum = {1'b0, page_beat_r} + 9'(len);
  assign issue = row_active_r && !i_stop && !len_full && (!aw_valid_r || i_aw_ready) &&
      (ready_beats_r >= BEAT_CNT_W'(len)) && (outstanding_r != '1);
  assign row_done = issue && (beats_left_r == seg_beats_t'(len));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      row_active_r  <= 1'b0;
      aw_valid_r    <= 1'b0;
      ready_beats_r <= '0;
      outstanding_r <= '0;
    end else begin
      if (row_pop) row_active_r <= 1'b1;
      else if (row_done || i_stop) row_active_r <= 1'b0;

      if (issue) aw_valid_r <= 1'b1;
      else if (i_aw_ready) aw_valid_r <= 1'b0;

      ready_beats_r <= ready_beats_r + BEAT_CNT_W'(beat_push) - (issue ? BEAT_CNT_W'(len) : '0);
      if (i_stop) ready_beats_r <= '0;

      if (issue && !i_b_valid) outstanding_r <= outstanding_r + 1'b1;
      if (!issue && i_b_valid) outstanding_r <= outstanding_r - 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (row_pop) begin
      {page_r, page_beat_r} <= row_start[AXI_ADDR_W-1:4];
      beats_left_r <= row_head[ROW_W_BITS-1:AXI_ADDR_W];
    end else if (issue) begin
      page_beat_r  <= beat_sum[7:0];
      beats_left_r <= beats_left_r - seg_beats_t'(len);
      if (beat_sum[8]) page_r <= page_r + 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (issue) begin
      aw_addr_r <= {page_r, page_beat_r, 4'h0};
      aw_len_r  <= AXI_LEN_W'(len - 1'b1);
    end
  end

  assign o_aw_valid = aw_valid_r;
  assign o_aw_addr  = aw_addr_r;
  assign o_aw_len   = aw_len_r;

  // WRITE DATA
  logic [                   LEN_W-1:0] w_count_r;
  logic                                w_beat;
  logic                                w_last;
  logic                                drain;
  logic [$clog2(LEN_FIFO_DEPTH+1)-1:0] len_count;

  skr_fifo #(
      .DEPTH(LEN_FIFO_DEPTH),
      .WIDTH(LEN_W)
  ) u_lengths (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_flush(1'b0),
      .i_push (issue),
      .i_data (len),
      .o_full (len_full),
      .i_pop  (w_beat && w_last),
      .o_data (len_head),
      .o_empty(len_empty),
      .o_count(len_count)
  );

  assign o_w_valid = !len_empty && !beat_empty;
  assign w_last = (w_count_r == len_head - 1'b1);
  assign w_beat = o_w_valid && i_w_ready;

  // Beats that no burst will carry are dropped once a stop has sent every burst.
  assign drain = i_stop && len_empty && !beat_empty;
  assign beat_pop = w_beat || drain;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) w_count_r <= '0;
    else if (w_beat) w_count_r <= w_last ? '0 : w_count_r + 1'b1;
  end

  assign o_w_data = beat_head[AXI_DATA_W-1:0];
  assign o_w_strb = beat_head[BEAT_W-1:AXI_DATA_W];
  assign o_w_last = w_last;

  // RESPONSES
  logic wr_error_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) wr_error_r <= 1'b0;
    else wr_error_r <= i_b_valid && i_b_error;
  end

  assign o_wr_error = wr_error_r;

  assign o_idle = !row_active_r && row_empty && beat_empty && (len_count == '0) && !aw_valid_r &&
      (outstanding_r == '0) && (pack_strb_r == '0);

  // ASSERTIONS
`ifndef SYNTHESIS
  a_beat_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) beat_push |-> !beat_full)
  else $error("skr_base_writer: beat buffer overflow");

  a_row_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) row_push |-> !row_full)
  else $error("skr_base_writer: row buffer overflow");

  a_burst_in_page :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      issue |-> (9'(page_beat_r) + 9'(len) <= 9'(PAGE_BEATS)) && (len != '0))
  else $error("skr_base_writer: burst crosses 4 KB");

  logic aw_wait;
  logic [AXI_ADDR_W+AXI_LEN_W:0] aw_word;
  logic [2*AXI_ADDR_W+1:0] row_sum_word;

  assign aw_wait = o_aw_valid && !i_aw_ready;
  assign aw_word = {o_aw_valid, o_aw_addr, o_aw_len};
  assign row_sum_word = {x0_add_r, row_addr_r, step_r};

  a_aw_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rst_n && aw_wait |=> $stable(aw_word))
  else $error("skr_base_writer: AW changed before it was taken");

  a_response_owed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_b_valid |-> outstanding_r != '0)
  else $error("skr_base_writer: response with no burst");

  a_row_sum_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) row_push |-> $stable(row_sum_word))
  else $error("skr_base_writer: row address sum not ready");

  a_row_aligned :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) row_pop |-> row_start[3:0] == '0)
  else $error("skr_base_writer: row address not aligned to a beat");

  a_stripe_aligned :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      take && sample_sos_r |-> (sample_x0_r[3:0] == '0) && (i_base_addr[3:0] == '0) &&
      (i_base_pitch[3:0] == '0))
  else $error("skr_base_writer: row segment not aligned to a beat");
`endif

endmodule
