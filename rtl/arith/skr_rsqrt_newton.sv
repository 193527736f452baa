// One Newton-Raphson step of the reciprocal square root, seven register stages.
module skr_rsqrt_newton
  import skr_arith_pkg::*;
#(
    parameter int unsigned SIDE_W = 1
) (
    input  logic                  i_clk,
    input  logic                  i_rst_n,
    input  logic                  i_flush,
    input  logic                  i_valid,
    input  rsqrt_y_t              i_y,
    input  rsqrt_m_t              i_m,
    input  logic     [SIDE_W-1:0] i_side,
    output logic                  o_valid,
    output rsqrt_y_t              o_y,
    output rsqrt_m_t              o_m,
    output logic     [SIDE_W-1:0] o_side
);

  localparam int unsigned SQUARE_W = 2 * RSQRT_Y_W;
  localparam int unsigned PRODUCT_W = RSQRT_M_W + RSQRT_T_W;
  localparam int unsigned SCALED_W = RSQRT_Y_W + RSQRT_C_W;
  localparam int unsigned SQUARE_SHIFT = 24;
  localparam int unsigned PRODUCT_SHIFT = 22;
  localparam int unsigned SCALED_SHIFT = 25;
  localparam int unsigned Y_DELAY = 5;  // square, product and correction
  localparam int unsigned NARROW_SLICE_W = 8;
  localparam int unsigned WIDE_SLICE_W = 9;
  localparam logic [RSQRT_C_W-1:0] THREE = RSQRT_C_W'(3) << SQUARE_SHIFT;  // 3 in Q.24

  // valid_r[s] marks the data that has passed s + 1 registers.
  logic [RSQRT_NEWTON_LATENCY-1:0] valid_r;
  rsqrt_y_t y_r[Y_DELAY];
  rsqrt_m_t m_r[RSQRT_NEWTON_LATENCY];
  logic [SIDE_W-1:0] side_r[RSQRT_NEWTON_LATENCY];

  logic square_valid;
  logic [SQUARE_W-1:0] square;
  logic [RSQRT_T_W-1:0] t;
  logic product_valid;
  logic [PRODUCT_W-1:0] product;
  logic [RSQRT_U_W-1:0] u;
  logic [RSQRT_C_W-1:0] correction_r;
  logic scaled_valid;
  logic [SCALED_W-1:0] scaled;

  // SQUARE
  skr_mult_pipe #(
      .A_W(RSQRT_Y_W),
      .B_W(RSQRT_Y_W),
      .SLICE_W(NARROW_SLICE_W)
  ) u_square (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_flush(i_flush),
      .i_valid(i_valid),
      .i_a    (i_y),
      .i_b    (i_y),
      .o_valid(square_valid),
      .o_p    (square)
  );

  assign t = square[SQUARE_SHIFT+:RSQRT_T_W];

  // PRODUCT WITH THE MANTISSA
  skr_mult_pipe #(
      .A_W(RSQRT_M_W),
      .B_W(RSQRT_T_W),
      .SLICE_W(NARROW_SLICE_W)
  ) u_product (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_flush(i_flush),
      .i_valid(square_valid),
      .i_a    (m_r[1]),
      .i_b    (t),
      .o_valid(product_valid),
      .o_p    (product)
  );

  assign u = product[PRODUCT_SHIFT+:RSQRT_U_W];

  // CORRECTION
  always_ff @(posedge i_clk) begin
    if (product_valid) correction_r <= THREE - RSQRT_C_W'(u);
  end

  // SCALED ESTIMATE
  skr_mult_pipe #(
      .A_W(RSQRT_Y_W),
      .B_W(RSQRT_C_W),
      .SLICE_W(WIDE_SLICE_W)
  ) u_scaled (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_flush(i_flush),
      .i_valid(valid_r[Y_DELAY-1]),
      .i_a    (y_r[Y_DELAY-1]),
      .i_b    (correction_r),
      .o_valid(scaled_valid),
      .o_p    (scaled)
  );

  // DELAY LINES
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) valid_r <= '0;
    else valid_r <= {valid_r[RSQRT_NEWTON_LATENCY-2:0], i_valid};
  end

  always_ff @(posedge i_clk) begin
    if (i_valid) begin
      y_r[0]    <= i_y;
      m_r[0]    <= i_m;
      side_r[0] <= i_side;
    end
    for (int stage = 1; stage < Y_DELAY; stage++) begin
      if (valid_r[stage-1]) y_r[stage] <= y_r[stage-1];
    end
    for (int stage = 1; stage < RSQRT_NEWTON_LATENCY; stage++) begin
      if (valid_r[stage-1]) begin
        m_r[stage]    <= m_r[stage-1];
        side_r[stage] <= side_r[stage-1];
      end
    end
  end

  // OUTPUTS
  logic unused_low;

  assign unused_low = ^{
    square[SQUARE_SHIFT-1:0],
    product[PRODUCT_SHIFT-1:0],
    scaled[SCALED_SHIFT-1:0]
  };

  assign o_valid = scaled_valid;
  assign o_y = scaled[SCALED_SHIFT+:RSQRT_Y_W];
  assign o_m = m_r[RSQRT_NEWTON_LATENCY-1];
  assign o_side = side_r[RSQRT_NEWTON_LATENCY-1];

  // ASSERTIONS
`ifndef SYNTHESIS
  a_aligned :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
      (square_valid == valid_r[1]) && (product_valid == valid_r[3])
      && (scaled_valid == valid_r[RSQRT_NEWTON_LATENCY-1]))
  else $error("skr_rsqrt_newton: multiplier out of step with the delay lines");

  // The widths of u and y hold for every mantissa, which the unit testbench sweeps.
  a_product_fits :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
      product_valid |-> (product[PRODUCT_W-1:PRODUCT_SHIFT+RSQRT_U_W] == '0)
                        && (RSQRT_C_W'(u) <= THREE))
  else $error("skr_rsqrt_newton: u out of range");

  a_scaled_fits :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
      scaled_valid |-> scaled[SCALED_W-1:SCALED_SHIFT+RSQRT_Y_W] == '0)
  else $error("skr_rsqrt_newton: y beyond %0d bits", RSQRT_Y_W);
`endif

endmodule
