// Pipelined reciprocal square root, (y, q) with 1/sqrt(a) ~ y 2^-(24 + q).
module skr_rsqrt
  import skr_arith_pkg::*;
  import skr_kp_tables_pkg::*;
#(
    parameter int unsigned TAG_W = 1
) (
    input  logic                  i_clk,
    input  logic                  i_rst_n,
    input  logic                  i_flush,
    input  logic                  i_valid,
    input  rsqrt_in_t             i_a,
    input  logic      [TAG_W-1:0] i_tag,
    output logic                  o_valid,
    output rsqrt_y_t              o_y,
    output rsqrt_q_t              o_q,
    output logic      [TAG_W-1:0] o_tag
);

  localparam int unsigned PAIRS = RSQRT_IN_W / 2;
  localparam int unsigned M_FRAC_W = RSQRT_M_W - 2;  // 22
  localparam int unsigned SEED_INDEX_W = 6;
  localparam int unsigned SEED_LSB = RSQRT_M_W - SEED_INDEX_W;  // 18
  localparam int unsigned SEED_W = 16;
  localparam int unsigned SEED_OFFSET = 16;
  localparam int unsigned SIDE_W = RSQRT_Q_W + TAG_W;

  typedef logic [SEED_INDEX_W-1:0] seed_index_t;
  typedef logic [SIDE_W-1:0] side_t;
  typedef logic [SEED_W-1:0] seed_table_t[2**SEED_INDEX_W];

  function automatic seed_table_t padded_seeds();
    seed_table_t table_out;
    for (int entry = 0; entry < 2 ** SEED_INDEX_W; entry++) begin
      table_out[entry] = (entry >= SEED_OFFSET) ? RSQRT_SEED[entry-SEED_OFFSET] : '0;
    end
    return table_out;
  endfunction

  localparam seed_table_t SEED_TABLE = padded_seeds();

  logic valid_norm_r;
  rsqrt_in_t a_r;
  rsqrt_q_t q_nxt;
  rsqrt_q_t q_norm_r;
  logic [TAG_W-1:0] tag_norm_r;

  logic valid_shift_r;
  rsqrt_m_t m_nxt;
  rsqrt_m_t m_shift_r;
  rsqrt_q_t q_shift_r;
  logic [TAG_W-1:0] tag_shift_r;

  logic valid_seed_r;
  seed_index_t seed_index;
  rsqrt_y_t seed_nxt;
  rsqrt_y_t seed_r;
  rsqrt_m_t m_seed_r;
  side_t side_seed_r;

  logic [RSQRT_NEWTON_STEPS:0] newton_valid;
  rsqrt_y_t newton_y[RSQRT_NEWTON_STEPS+1];
  rsqrt_m_t newton_m[RSQRT_NEWTON_STEPS+1];
  side_t newton_side[RSQRT_NEWTON_STEPS+1];

  // EXPONENT
  // q is the index of the highest nonzero bit pair, and 0 for a zero input.
  always_comb begin
    q_nxt = '0;
    for (int pair = 0; pair < PAIRS; pair++) begin
      if (i_a[2*pair+:2] != 2'b00) q_nxt = RSQRT_Q_W'(pair);
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_valid) begin
      a_r        <= i_a;
      q_norm_r   <= q_nxt;
      tag_norm_r <= i_tag;
    end
  end

  // MANTISSA
  // m = a 2^(22 - 2 q), taken from a shifted left by 22 and right by 2 q.
  assign m_nxt = RSQRT_M_W'({a_r, M_FRAC_W'(0)} >> {q_norm_r, 1'b0});

  always_ff @(posedge i_clk) begin
    if (valid_norm_r) begin
      m_shift_r   <= m_nxt;
      q_shift_r   <= q_norm_r;
      tag_shift_r <= tag_norm_r;
    end
  end

  // SEED
  // The table is indexed by the top six bits of m, with zeros below entry 16.
  // Only a zero input reaches them, and a zero seed stays zero through every
  // Newton step, so the result needs no late override.
  assign seed_index = m_shift_r[SEED_LSB+:SEED_INDEX_W];
  assign seed_nxt   = rsqrt_y_t'(SEED_TABLE[seed_index]) << RSQRT_SEED_SHIFT;

  always_ff @(posedge i_clk) begin
    if (valid_shift_r) begin
      seed_r      <= seed_nxt;
      m_seed_r    <= m_shift_r;
      side_seed_r <= {q_shift_r, tag_shift_r};
    end
  end

  // NEWTON STEPS
  assign newton_valid[0] = valid_seed_r;
  assign newton_y[0]     = seed_r;
  assign newton_m[0]     = m_seed_r;
  assign newton_side[0]  = side_seed_r;

  for (genvar step = 0; step < RSQRT_NEWTON_STEPS; step++) begin : g_newton
    skr_rsqrt_newton #(
        .SIDE_W(SIDE_W)
    ) u_newton (
        .i_clk  (i_clk),
        .i_rst_n(i_rst_n),
        .i_flush(i_flush),
        .i_valid(newton_valid[step]),
        .i_y    (newton_y[step]),
        .i_m    (newton_m[step]),
        .i_side (newton_side[step]),
        .o_valid(newton_valid[step+1]),
        .o_y    (newton_y[step+1]),
        .o_m    (newton_m[step+1]),
        .o_side (newton_side[step+1])
    );
  end

  // VALID
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      valid_norm_r  <= 1'b0;
      valid_shift_r <= 1'b0;
      valid_seed_r  <= 1'b0;
    end else begin
      valid_norm_r  <= i_valid;
      valid_shift_r <= valid_norm_r;
      valid_seed_r  <= valid_shift_r;
    end
  end

  // OUTPUTS
  assign o_valid      = newton_valid[RSQRT_NEWTON_STEPS];
  assign o_y          = newton_y[RSQRT_NEWTON_STEPS];
  assign {o_q, o_tag} = newton_side[RSQRT_NEWTON_STEPS];

  // ASSERTIONS
`ifndef SYNTHESIS
  // The antecedent samples the reset and the flush because disable iff reads their
  // current values, which may already be released in the clock that ignores i_valid.
  a_latency :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
      i_valid && i_rst_n && !i_flush |-> ##RSQRT_LATENCY o_valid)
  else $error("skr_rsqrt: missing output");

  a_no_extra :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
      !i_valid |-> ##RSQRT_LATENCY !o_valid)
  else $error("skr_rsqrt: output without input");

  a_input_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush) i_valid |-> !$isunknown(i_a))
  else $error("skr_rsqrt: unknown input");

  a_output_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush) o_valid |-> !$isunknown(
      {o_y, o_q}
  ))
  else $error("skr_rsqrt: unknown result");

  a_mantissa_normal :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
      valid_shift_r |-> (m_shift_r[RSQRT_M_W-1-:2] != 2'b00) || (m_shift_r == '0))
  else $error("skr_rsqrt: mantissa not normalized");

  a_result_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
      o_valid |-> o_y[RSQRT_Y_W-1] || (o_y == '0))
  else $error("skr_rsqrt: result below one half");
`endif

endmodule
