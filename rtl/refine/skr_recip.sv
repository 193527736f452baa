// Pipelined reciprocal: leading-one normalization, table seed and two Newton-Raphson steps.
module skr_recip
  import skr_refine_pkg::*;
  import skr_kp_tables_pkg::*;
(
    input  logic      i_clk,
    input  logic      i_rst_n,
    input  logic      i_flush,
    input  logic      i_valid,
    input  recip_in_t i_a,
    output logic      o_valid,
    output recip_y_t  o_y,
    output recip_p_t  o_p
);

  localparam int unsigned SEED_INDEX_LSB = RECIP_M_W - 7;  // (m >> 17) & 63
  localparam int unsigned SEED_SHIFT = 8;
  localparam int unsigned PROD_W = RECIP_M_W + RECIP_SEED_W;  // m y
  localparam int unsigned CORR_W = 25;  // 2^25 - P
  localparam int unsigned NEXT_W = RECIP_SEED_W + CORR_W;  // y (2^25 - P)
  localparam int unsigned HIGH_Y_W = RECIP_SEED_W - RECIP_HALF_W;
  localparam int unsigned HIGH_C_W = CORR_W - RECIP_HALF_W;
  localparam int unsigned PROD_SHIFT = 23;
  localparam int unsigned NEXT_SHIFT = 24;
  localparam logic [CORR_W:0] TWO_25 = (CORR_W + 1)'(1) << CORR_W;
  localparam recip_y_t ZERO_Y = '1;

  // LEADING ONE
  recip_p_t  lead_p;
  recip_p_t  lead_shift;
  logic      lead_valid_r;
  recip_in_t lead_a_r;
  recip_p_t  lead_p_r;
  recip_p_t  lead_shift_r;

  always_comb begin
    lead_p = '0;
    for (int bit_index = 0; bit_index < RECIP_IN_W; bit_index++) begin
      if (i_a[bit_index]) lead_p = RECIP_P_W'(bit_index);
    end
    lead_shift = RECIP_P_W'(RECIP_IN_W - 1) - lead_p;
  end

  always_ff @(posedge i_clk) begin
    lead_a_r     <= i_a;
    lead_p_r     <= lead_p;
    lead_shift_r <= lead_shift;
  end

  // NORMALIZATION
  recip_in_t   norm_full;
  logic        norm_valid_r;
  recip_side_t norm_r;

  assign norm_full = lead_a_r << lead_shift_r;

  always_ff @(posedge i_clk) begin
    norm_r.m    <= RECIP_M_W'(norm_full >> (RECIP_IN_W - RECIP_M_W));
    norm_r.p    <= lead_p_r;
    norm_r.zero <= (lead_a_r == '0);
  end

  // SEED
  logic        seed_valid_r;
  recip_side_t seed_side_r;
  recip_est_t  seed_y_r;

  always_ff @(posedge i_clk) begin
    seed_side_r <= norm_r;
    seed_y_r    <= {RECIP_SEED[norm_r.m[SEED_INDEX_LSB+:6]], SEED_SHIFT'(0)};
  end

  // NEWTON-RAPHSON STEPS
  // Each step spends five clocks: two split products of m y, their sum, the correction
  // 2^25 - P, two split products of y times the correction and their sum.
  logic        step_valid[RECIP_STEPS+1];
  recip_side_t step_side [RECIP_STEPS+1];
  recip_est_t  step_y    [RECIP_STEPS+1];

  assign step_valid[0] = seed_valid_r;
  assign step_side[0]  = seed_side_r;
  assign step_y[0]     = seed_y_r;

  for (genvar step = 0; step < RECIP_STEPS; step++) begin : g_step

    // PRODUCT m y
    logic [RECIP_M_W+HIGH_Y_W-1:0] prod_high_r;
    logic [RECIP_M_W+RECIP_HALF_W-1:0] prod_low_r;
    recip_side_t prod_side_r;
    recip_est_t prod_y_r;

    always_ff @(posedge i_clk) begin
      prod_high_r <= (RECIP_M_W + HIGH_Y_W)'(step_side[step].m) *
          (RECIP_M_W + HIGH_Y_W)'(step_y[step][RECIP_SEED_W-1:RECIP_HALF_W]);
      prod_low_r  <= (RECIP_M_W + RECIP_HALF_W)'(step_side[step].m) *
          (RECIP_M_W + RECIP_HALF_W)'(step_y[step][RECIP_HALF_W-1:0]);
      prod_side_r <= step_side[step];
      prod_y_r <= step_y[step];
    end

    // SUM P
    logic [PROD_W-1:0] prod_sum;
    logic [CORR_W-1:0] sum_p_r;
    recip_side_t sum_side_r;
    recip_est_t sum_y_r;

    assign prod_sum = {prod_high_r, RECIP_HALF_W'(0)} + PROD_W'(prod_low_r);

    always_ff @(posedge i_clk) begin
      sum_p_r    <= CORR_W'(prod_sum >> PROD_SHIFT);
      sum_side_r <= prod_side_r;
      sum_y_r    <= prod_y_r;
    end

    // CORRECTION
    logic [CORR_W-1:0] corr_r;
    recip_side_t corr_side_r;
    recip_est_t corr_y_r;

    always_ff @(posedge i_clk) begin
      corr_r      <= CORR_W'(TWO_25 - (CORR_W + 1)'(sum_p_r));
      corr_side_r <= sum_side_r;
      corr_y_r    <= sum_y_r;
    end

    // PRODUCT y (2^25 - P)
    logic [RECIP_SEED_W+HIGH_C_W-1:0] next_high_r;
    logic [RECIP_SEED_W+RECIP_HALF_W-1:0] next_low_r;
    recip_side_t next_side_r;

    always_ff @(posedge i_clk) begin
      next_high_r <= (RECIP_SEED_W + HIGH_C_W)'(corr_y_r) *
          (RECIP_SEED_W + HIGH_C_W)'(corr_r[CORR_W-1:RECIP_HALF_W]);
      next_low_r  <= (RECIP_SEED_W + RECIP_HALF_W)'(corr_y_r) *
          (RECIP_SEED_W + RECIP_HALF_W)'(corr_r[RECIP_HALF_W-1:0]);
      next_side_r <= corr_side_r;
    end

    // SUM y
    logic [NEXT_W-1:0] next_sum;
    recip_side_t new_side_r;
    recip_est_t new_y_r;

    assign next_sum = {next_high_r, RECIP_HALF_W'(0)} + NEXT_W'(next_low_r);

    always_ff @(posedge i_clk) begin
      new_y_r    <= RECIP_SEED_W'(next_sum >> NEXT_SHIFT);
      new_side_r <= next_side_r;
    end

    // VALID
    logic [4:0] valid_r;

    always_ff @(posedge i_clk) begin
      if (!i_rst_n || i_flush) valid_r <= '0;
      else valid_r <= {valid_r[3:0], step_valid[step]};
    end

    assign step_valid[step+1] = valid_r[4];
    assign step_side[step+1]  = new_side_r;
    assign step_y[step+1]     = new_y_r;

`ifndef SYNTHESIS
    // The estimate stays below 2^24 for every mantissa, so its top bit is dropped.
    a_estimate_width :
    assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
        valid_r[3] && !next_side_r.zero |-> !next_sum[NEXT_W-1])
    else $error("skr_recip: estimate reached 2^24");
`endif
  end

  // VALID PIPELINE
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      lead_valid_r <= 1'b0;
      norm_valid_r <= 1'b0;
      seed_valid_r <= 1'b0;
    end else begin
      lead_valid_r <= i_valid;
      norm_valid_r <= lead_valid_r;
      seed_valid_r <= norm_valid_r;
    end
  end

  // OUTPUT
  assign o_valid = step_valid[RECIP_STEPS];
  assign o_y = step_side[RECIP_STEPS].zero ? ZERO_Y : RECIP_Y_W'(step_y[RECIP_STEPS]);
  assign o_p = step_side[RECIP_STEPS].p;

  // ASSERTIONS
`ifndef SYNTHESIS
  logic [RECIP_LATENCY-1:0] issued_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) issued_r <= '0;
    else issued_r <= {issued_r[RECIP_LATENCY-2:0], i_valid};
  end

  a_mantissa_normalized :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
      seed_valid_r && !seed_side_r.zero |-> seed_side_r.m[RECIP_M_W-1])
  else $error("skr_recip: mantissa not normalized");

  a_fixed_latency :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
      i_valid && i_rst_n && !i_flush |-> ##RECIP_LATENCY o_valid)
  else $error("skr_recip: output missing at the fixed latency");

  a_no_extra_output :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
      o_valid |-> issued_r[RECIP_LATENCY-1])
  else $error("skr_recip: output without an input");
`endif

endmodule
