// Normalization of the merged histogram: shift, clamp at 0.2, renormalize and round to bytes.
module skr_desc_norm
  import skr_pkg::*;
  import skr_arith_pkg::*;
  import skr_desc_pkg::*;
(
    input  logic                      i_clk,
    input  logic                      i_rst_n,
    input  logic                      i_flush,
    // MERGED HISTOGRAM
    input  logic                      i_wr_valid,
    input  step_t                     i_wr_step,
    input  hist_group_t               i_wr_data,
    output logic        [SPATIAL-1:0] o_row_free,
    // DESCRIPTOR
    output logic                      o_desc_valid,
    input  logic                      i_desc_ready,
    output desc_t                     o_desc,
    output logic                      o_idle
);

  localparam int unsigned ROW_STEP_W = $clog2(STEPS_PER_ROW);
  localparam int unsigned BITLEN_W = $clog2(HIST_W + 1);
  localparam int unsigned SCALED_W = NORM_W + RSQRT_Y_W;  // v y1
  localparam int unsigned ROUNDED_W = CLAMP_W + RSQRT_Y_W;  // a y2
  localparam int unsigned SHIFTED_W = 32;
  localparam int unsigned BYTE_W = 8;
  localparam int unsigned V_SHIFT = 8;
  localparam int unsigned B_ROUND = 14;
  localparam int unsigned B_SHIFT = 15;
  localparam int unsigned MULT_LATENCY = 2;
  localparam int unsigned SHIFT_AMOUNT_W = RSQRT_Q_W + 1;
  localparam step_t LAST_STEP = step_t'(PASS_STEPS - 1);

  typedef logic [PASS_WIDTH-1:0][NORM_W-1:0] norm_group_t;
  typedef logic [PASS_WIDTH-1:0][CLAMP_W-1:0] clamp_group_t;

  typedef struct packed {
    logic pass;  // 0 for the sum of pass 1, 1 for that of pass 2
    logic bank;
  } rsqrt_tag_t;

  // STORE BANKS
  // The shifted and clamped stores hold two jobs each, so that a pass never
  // waits for the next pass of the previous job to finish reading.
  logic s_bank_r;  // bank of the next pass 1
  logic s_cur_bank_r;
  logic a_bank_r;  // shifted bank of the next pass 2
  logic a_cur_bank_r;
  logic a_wbank_r;  // clamped bank of the next pass 2
  logic a_cur_wbank_r;
  logic b_bank_r;  // clamped bank of the next pass 3
  logic b_cur_bank_r;

  logic [1:0] y1_valid_r;  // per bank
  rsqrt_y_t [1:0] y1_r;
  rsqrt_q_t [1:0] q1_r;
  logic [1:0] y2_valid_r;
  rsqrt_y_t [1:0] y2_r;
  rsqrt_q_t [1:0] q2_r;

  // MERGED HISTOGRAM STORE
  logic [SPATIAL-1:0] row_full_r;
  hist_t or_r;  // OR of every bin, for the bit length of the largest
  logic s_read;
  step_t s_step_r;
  hist_group_t h_data;

  skr_ram_1r1w #(
      .DEPTH(PASS_STEPS),
      .WIDTH($bits(hist_group_t))
  ) u_hist_store (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_rd_en  (s_read),
      .i_rd_addr(s_step_r),
      .o_rd_data(h_data),
      .i_wr_en  (i_wr_valid),
      .i_wr_addr(i_wr_step),
      .i_wr_data(i_wr_data)
  );

  always_ff @(posedge i_clk) begin
    if (i_wr_valid) begin
      if (i_wr_step == '0) or_r <= i_wr_data[0] | i_wr_data[1] | i_wr_data[2] | i_wr_data[3];
      else or_r <= or_r | i_wr_data[0] | i_wr_data[1] | i_wr_data[2] | i_wr_data[3];
    end
  end

  assign o_row_free = ~row_full_r;

  // PASS 1: SHIFT AND SQUARES
  logic s_busy_r;
  logic s_read_r;
  logic s_start;
  logic [SHIFT_W-1:0] e_r;
  logic [SHIFT_W-1:0] e_nxt;
  logic s1_valid_r;
  logic s1_last_r;
  step_t s1_step_r;
  logic s2_valid_r;
  logic s2_last_r;
  step_t s2_step_r;
  norm_group_t s2_value_r;
  logic [1:0] v_full_r;  // per bank of the shifted store
  logic s_sum_valid;
  logic [SUM_V_W-1:0] s_sum;

  // e = max(0, bitlen(max h) - 16), from the OR of every bin.
  always_comb begin
    automatic logic [BITLEN_W-1:0] length = '0;
    for (int bit_index = 0; bit_index < HIST_W; bit_index++) begin
      if (or_r[bit_index]) length = BITLEN_W'(bit_index + 1);
    end
    e_nxt = (length > BITLEN_W'(NORM_W)) ? SHIFT_W'(length - BITLEN_W'(NORM_W)) : '0;
  end

  assign s_start = !s_busy_r && (&row_full_r) && !v_full_r[s_bank_r] && !y1_valid_r[s_bank_r];
  assign s_read  = s_read_r;

  always_ff @(posedge i_clk) begin
    if (s_start) e_r <= e_nxt;
    if (s_read_r) s1_step_r <= s_step_r;
    if (s1_valid_r) begin
      for (int position = 0; position < PASS_WIDTH; position++) begin
        s2_value_r[position] <= NORM_W'(h_data[position] >> e_r);
      end
      s2_step_r <= s1_step_r;
      s2_last_r <= s1_last_r;
    end
  end

  skr_desc_sumsq #(
      .IN_W (NORM_W),
      .SUM_W(SUM_V_W)
  ) u_sum_v (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_flush(i_flush),
      .i_valid(s2_valid_r),
      .i_last (s2_last_r),
      .i_value(s2_value_r),
      .o_valid(s_sum_valid),
      .o_sum  (s_sum)
  );

  // SHIFTED HISTOGRAM STORE
  logic a_read;
  step_t a_step_r;
  norm_group_t v_data;

  skr_ram_1r1w #(
      .DEPTH(2 * PASS_STEPS),
      .WIDTH($bits(norm_group_t))
  ) u_norm_store (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_rd_en  (a_read),
      .i_rd_addr({a_cur_bank_r, a_step_r}),
      .o_rd_data(v_data),
      .i_wr_en  (s2_valid_r),
      .i_wr_addr({s_cur_bank_r, s2_step_r}),
      .i_wr_data(s2_value_r)
  );

  // RECIPROCAL SQUARE ROOT
  // Both sums share one unit, the later job first when they meet.
  logic s_req_r;
  logic [SUM_V_W-1:0] s_req_sum_r;
  logic a_req_r;
  logic [SUM_A_W-1:0] a_req_sum_r;
  logic a_sum_valid;
  logic [SUM_A_W-1:0] a_sum;
  logic rsqrt_valid;
  rsqrt_in_t rsqrt_in;
  rsqrt_tag_t rsqrt_tag;
  logic rsqrt_out_valid;
  rsqrt_y_t rsqrt_y;
  rsqrt_q_t rsqrt_q;
  rsqrt_tag_t rsqrt_out_tag;

  assign rsqrt_valid = s_req_r || a_req_r;
  assign rsqrt_tag = a_req_r ?
      '{pass: 1'b1, bank: a_cur_wbank_r} :
      '{pass: 1'b0, bank: s_cur_bank_r};
  assign rsqrt_in = a_req_r ? rsqrt_in_t'(a_req_sum_r) : rsqrt_in_t'(s_req_sum_r);

  always_ff @(posedge i_clk) begin
    if (s_sum_valid) s_req_sum_r <= s_sum;
    if (a_sum_valid) a_req_sum_r <= a_sum;
    if (rsqrt_out_valid && !rsqrt_out_tag.pass) begin
      y1_r[rsqrt_out_tag.bank] <= rsqrt_y;
      q1_r[rsqrt_out_tag.bank] <= rsqrt_q;
    end
    if (rsqrt_out_valid && rsqrt_out_tag.pass) begin
      y2_r[rsqrt_out_tag.bank] <= rsqrt_y;
      q2_r[rsqrt_out_tag.bank] <= rsqrt_q;
    end
  end

  skr_rsqrt #(
      .TAG_W($bits(rsqrt_tag_t))
  ) u_rsqrt (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_flush(i_flush),
      .i_valid(rsqrt_valid),
      .i_a    (rsqrt_in),
      .i_tag  (rsqrt_tag),
      .o_valid(rsqrt_out_valid),
      .o_y    (rsqrt_y),
      .o_q    (rsqrt_q),
      .o_tag  (rsqrt_out_tag)
  );

  // PASS 2: CLAMP AT 0.2
  logic a_busy_r;
  logic a_read_r;
  logic a_start;
  rsqrt_y_t a_y_r;
  rsqrt_q_t a_q_r;
  logic [MULT_LATENCY+1:0] a_valid_r;  // read, product stages, shift
  logic [MULT_LATENCY+1:0] a_last_r;
  step_t a_step_pipe_r[MULT_LATENCY+2];
  logic [PASS_WIDTH-1:0][SCALED_W-1:0] a_product;
  logic [PASS_WIDTH-1:0][SHIFTED_W-1:0] a_shifted_r;
  logic a_clamp_valid_r;
  logic a_clamp_last_r;
  step_t a_clamp_step_r;
  clamp_group_t a_clamp_r;
  logic [1:0] abuf_full_r;  // per bank of the clamped store

  assign a_start = !a_busy_r && v_full_r[a_bank_r] && y1_valid_r[a_bank_r]
      && !abuf_full_r[a_wbank_r] && !y2_valid_r[a_wbank_r];
  assign a_read = a_read_r;

  for (genvar position = 0; position < PASS_WIDTH; position++) begin : g_scale
    // The pass keeps its own valid pipeline.
    /* verilator lint_off PINCONNECTEMPTY */
    skr_mult_pipe #(
        .A_W    (NORM_W),
        .B_W    (RSQRT_Y_W),
        .SLICE_W(8)
    ) u_scale (
        .i_clk  (i_clk),
        .i_rst_n(i_rst_n),
        .i_flush(i_flush),
        .i_valid(a_valid_r[0]),
        .i_a    (v_data[position]),
        .i_b    (a_y_r),
        .o_valid(),
        .o_p    (a_product[position])
    );
    /* verilator lint_on PINCONNECTEMPTY */
  end

  always_ff @(posedge i_clk) begin
    if (a_start) begin
      a_y_r <= y1_r[a_bank_r];
      a_q_r <= q1_r[a_bank_r];
    end
    a_step_pipe_r[0] <= a_step_r;
    for (int stage = 1; stage < MULT_LATENCY + 2; stage++) begin
      a_step_pipe_r[stage] <= a_step_pipe_r[stage-1];
    end
    if (a_valid_r[MULT_LATENCY]) begin
      for (int position = 0; position < PASS_WIDTH; position++) begin
        a_shifted_r[position] <= SHIFTED_W'(a_product[position] >> (SHIFT_AMOUNT_W'(a_q_r) + SHIFT_AMOUNT_W'(V_SHIFT)));
      end
    end
    if (a_valid_r[MULT_LATENCY+1]) begin
      for (int position = 0; position < PASS_WIDTH; position++) begin
        a_clamp_r[position] <= (a_shifted_r[position] > SHIFTED_W'(CLAMP_LIMIT)) ?
            CLAMP_W'(CLAMP_LIMIT) : CLAMP_W'(a_shifted_r[position]);
      end
      a_clamp_step_r <= a_step_pipe_r[MULT_LATENCY+1];
      a_clamp_last_r <= a_last_r[MULT_LATENCY+1];
    end
  end

  skr_desc_sumsq #(
      .IN_W (CLAMP_W),
      .SUM_W(SUM_A_W)
  ) u_sum_a (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_flush(i_flush),
      .i_valid(a_clamp_valid_r),
      .i_last (a_clamp_last_r),
      .i_value(a_clamp_r),
      .o_valid(a_sum_valid),
      .o_sum  (a_sum)
  );

  // CLAMPED HISTOGRAM STORE
  logic b_read;
  step_t b_step_r;
  clamp_group_t abuf_data;

  skr_ram_1r1w #(
      .DEPTH(2 * PASS_STEPS),
      .WIDTH($bits(clamp_group_t))
  ) u_clamp_store (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_rd_en  (b_read),
      .i_rd_addr({b_cur_bank_r, b_step_r}),
      .o_rd_data(abuf_data),
      .i_wr_en  (a_clamp_valid_r),
      .i_wr_addr({a_cur_wbank_r, a_clamp_step_r}),
      .i_wr_data(a_clamp_r)
  );

  // PASS 3: BYTES
  logic b_busy_r;
  logic b_read_r;
  logic b_start;
  rsqrt_y_t b_y_r;
  rsqrt_q_t b_q_r;
  logic [MULT_LATENCY+2:0] b_valid_r;  // read, product stages, rounding, shift
  logic [MULT_LATENCY+2:0] b_last_r;
  step_t b_step_pipe_r[MULT_LATENCY+3];
  logic [PASS_WIDTH-1:0][ROUNDED_W-1:0] b_product;
  logic [PASS_WIDTH-1:0][ROUNDED_W:0] b_rounded_r;
  logic [PASS_WIDTH-1:0][SHIFTED_W-1:0] b_shifted_r;
  logic desc_valid_r;
  desc_t desc_r;

  assign b_start = !b_busy_r && abuf_full_r[b_bank_r] && y2_valid_r[b_bank_r] && !desc_valid_r;
  assign b_read  = b_read_r;

  for (genvar position = 0; position < PASS_WIDTH; position++) begin : g_bytes
    // The pass keeps its own valid pipeline.
    /* verilator lint_off PINCONNECTEMPTY */
    skr_mult_pipe #(
        .A_W    (CLAMP_W),
        .B_W    (RSQRT_Y_W),
        .SLICE_W(8)
    ) u_bytes (
        .i_clk  (i_clk),
        .i_rst_n(i_rst_n),
        .i_flush(i_flush),
        .i_valid(b_valid_r[0]),
        .i_a    (abuf_data[position]),
        .i_b    (b_y_r),
        .o_valid(),
        .o_p    (b_product[position])
    );
    /* verilator lint_on PINCONNECTEMPTY */
  end

  always_ff @(posedge i_clk) begin
    if (b_start) begin
      b_y_r <= y2_r[b_bank_r];
      b_q_r <= q2_r[b_bank_r];
    end
    b_step_pipe_r[0] <= b_step_r;
    for (int stage = 1; stage < MULT_LATENCY + 3; stage++) begin
      b_step_pipe_r[stage] <= b_step_pipe_r[stage-1];
    end
    if (b_valid_r[MULT_LATENCY]) begin
      for (int position = 0; position < PASS_WIDTH; position++) begin
        b_rounded_r[position] <= (ROUNDED_W + 1)'(b_product[position])
            + ((ROUNDED_W + 1)'(1) << (SHIFT_AMOUNT_W'(b_q_r) + SHIFT_AMOUNT_W'(B_ROUND)));
      end
    end
    if (b_valid_r[MULT_LATENCY+1]) begin
      for (int position = 0; position < PASS_WIDTH; position++) begin
        b_shifted_r[position] <= SHIFTED_W'(b_rounded_r[position] >> (SHIFT_AMOUNT_W'(b_q_r) + SHIFT_AMOUNT_W'(B_SHIFT)));
      end
    end
    if (b_valid_r[MULT_LATENCY+2]) begin
      for (int position = 0; position < PASS_WIDTH; position++) begin
        desc_r[{
          b_step_pipe_r[MULT_LATENCY+2], 2'(position)
        }] <= (b_shifted_r[position] > SHIFTED_W'(BYTE_MAX)) ? BYTE_W'(BYTE_MAX) :
            BYTE_W'(b_shifted_r[position]);
      end
    end
  end

  // PASS CONTROL
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      row_full_r      <= '0;
      s_busy_r        <= 1'b0;
      s_read_r        <= 1'b0;
      s_step_r        <= '0;
      s1_valid_r      <= 1'b0;
      s1_last_r       <= 1'b0;
      s2_valid_r      <= 1'b0;
      v_full_r        <= '0;
      s_bank_r        <= 1'b0;
      s_cur_bank_r    <= 1'b0;
      s_req_r         <= 1'b0;
      a_req_r         <= 1'b0;
      y1_valid_r      <= '0;
      y2_valid_r      <= '0;
      a_busy_r        <= 1'b0;
      a_read_r        <= 1'b0;
      a_step_r        <= '0;
      a_valid_r       <= '0;
      a_last_r        <= '0;
      a_clamp_valid_r <= 1'b0;
      abuf_full_r     <= '0;
      a_bank_r        <= 1'b0;
      a_cur_bank_r    <= 1'b0;
      a_wbank_r       <= 1'b0;
      a_cur_wbank_r   <= 1'b0;
      b_bank_r        <= 1'b0;
      b_cur_bank_r    <= 1'b0;
      b_busy_r        <= 1'b0;
      b_read_r        <= 1'b0;
      b_step_r        <= '0;
      b_valid_r       <= '0;
      b_last_r        <= '0;
      desc_valid_r    <= 1'b0;
    end else begin
      // histogram rows
      for (int row = 0; row < SPATIAL; row++) begin
        if (i_wr_valid && i_wr_step == {2'(row), {ROW_STEP_W{1'b1}}}) row_full_r[row] <= 1'b1;
        if (s_read_r && s_step_r == {2'(row), {ROW_STEP_W{1'b1}}}) row_full_r[row] <= 1'b0;
      end

      // pass 1
      if (s_start) begin
        s_busy_r <= 1'b1;
        s_read_r <= 1'b1;
        s_cur_bank_r <= s_bank_r;
        s_bank_r <= !s_bank_r;
      end else if (s_read_r) begin
        s_step_r <= s_step_r + 1'b1;
        if (s_step_r == LAST_STEP) s_read_r <= 1'b0;
      end
      s1_valid_r <= s_read_r;
      s1_last_r  <= s_read_r && s_step_r == LAST_STEP;
      s2_valid_r <= s1_valid_r;
      if (s2_valid_r && s2_last_r) v_full_r[s_cur_bank_r] <= 1'b1;
      if (a_read_r && a_step_r == LAST_STEP) v_full_r[a_cur_bank_r] <= 1'b0;

      // reciprocal square roots
      if (s_sum_valid) s_req_r <= 1'b1;
      else if (!a_req_r) s_req_r <= 1'b0;
      if (a_sum_valid) a_req_r <= 1'b1;
      else a_req_r <= 1'b0;
      if (rsqrt_out_valid && !rsqrt_out_tag.pass) begin
        y1_valid_r[rsqrt_out_tag.bank] <= 1'b1;
        s_busy_r <= 1'b0;
      end
      if (a_start) y1_valid_r[a_bank_r] <= 1'b0;
      if (rsqrt_out_valid && rsqrt_out_tag.pass) begin
        y2_valid_r[rsqrt_out_tag.bank] <= 1'b1;
        a_busy_r <= 1'b0;
      end
      if (b_start) y2_valid_r[b_bank_r] <= 1'b0;

      // pass 2
      if (a_start) begin
        a_busy_r <= 1'b1;
        a_read_r <= 1'b1;
        a_cur_bank_r <= a_bank_r;
        a_bank_r <= !a_bank_r;
        a_cur_wbank_r <= a_wbank_r;
        a_wbank_r <= !a_wbank_r;
      end else if (a_read_r) begin
        a_step_r <= a_step_r + 1'b1;
        if (a_step_r == LAST_STEP) a_read_r <= 1'b0;
      end
      a_valid_r <= {a_valid_r[MULT_LATENCY:0], a_read_r};
      a_last_r <= {a_last_r[MULT_LATENCY:0], a_read_r && a_step_r == LAST_STEP};
      a_clamp_valid_r <= a_valid_r[MULT_LATENCY+1];
      if (a_clamp_valid_r && a_clamp_last_r) abuf_full_r[a_cur_wbank_r] <= 1'b1;
      if (b_read_r && b_step_r == LAST_STEP) abuf_full_r[b_cur_bank_r] <= 1'b0;

      // pass 3
      if (b_start) begin
        b_busy_r <= 1'b1;
        b_read_r <= 1'b1;
        b_cur_bank_r <= b_bank_r;
        b_bank_r <= !b_bank_r;
      end else if (b_read_r) begin
        b_step_r <= b_step_r + 1'b1;
        if (b_step_r == LAST_STEP) b_read_r <= 1'b0;
      end
      b_valid_r <= {b_valid_r[MULT_LATENCY+1:0], b_read_r};
      b_last_r  <= {b_last_r[MULT_LATENCY+1:0], b_read_r && b_step_r == LAST_STEP};
      if (b_valid_r[MULT_LATENCY+2] && b_last_r[MULT_LATENCY+2]) begin
        b_busy_r     <= 1'b0;
        desc_valid_r <= 1'b1;
      end else if (i_desc_ready) begin
        desc_valid_r <= 1'b0;
      end
    end
  end

  assign o_desc_valid = desc_valid_r;
  assign o_desc = desc_r;
  assign o_idle = row_full_r == '0 && !s_busy_r && v_full_r == '0 && !a_busy_r
      && abuf_full_r == '0 && !b_busy_r && !desc_valid_r && y1_valid_r == '0 && y2_valid_r == '0;

  // ASSERTIONS
`ifndef SYNTHESIS
  a_row_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
      i_wr_valid |-> !row_full_r[i_wr_step[STEP_W-1-:2]])
  else $error("skr_desc_norm: histogram row written before it was read");

  a_rsqrt_single :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush) s_sum_valid |-> !s_req_r)
  else $error("skr_desc_norm: second pass-1 sum before the first was taken");

  a_y1_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
      rsqrt_out_valid && !rsqrt_out_tag.pass |-> !y1_valid_r[rsqrt_out_tag.bank])
  else $error("skr_desc_norm: pass-1 result overwritten");

  a_y2_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
      rsqrt_out_valid && rsqrt_out_tag.pass |-> !y2_valid_r[rsqrt_out_tag.bank])
  else $error("skr_desc_norm: pass-2 result overwritten");

  a_desc_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
      o_desc_valid && !i_desc_ready && i_rst_n && !i_flush |=> o_desc_valid && $stable(
      o_desc
  ))
  else $error("skr_desc_norm: descriptor changed before it was taken");

  a_clamp_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
      a_clamp_valid_r |-> a_clamp_r[0] <= CLAMP_W'(CLAMP_LIMIT))
  else $error("skr_desc_norm: clamped value above 0.2");
`endif

endmodule
