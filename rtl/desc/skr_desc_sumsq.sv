// Sum of squares over a pass, four values a clock, closed by the last group.
module skr_desc_sumsq
  import skr_desc_pkg::*;
#(
    parameter int unsigned IN_W  = 16,
    parameter int unsigned SUM_W = 39
) (
    input  logic                            i_clk,
    input  logic                            i_rst_n,
    input  logic                            i_flush,
    input  logic                            i_valid,
    input  logic                            i_last,
    input  logic [PASS_WIDTH-1:0][IN_W-1:0] i_value,
    output logic                            o_valid,
    output logic [     SUM_W-1:0]           o_sum
);

  localparam int unsigned SQUARE_W = 2 * IN_W;

  logic [PASS_WIDTH-1:0][SQUARE_W-1:0] square;
  // The four squares run in step, so the first valid serves them all.
  /* verilator lint_off UNUSEDSIGNAL */
  logic [PASS_WIDTH-1:0] square_valid;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [1:0] last_r;  // follows the multiplier stages
  logic pair_valid_r;
  logic pair_last_r;
  logic [1:0][SUM_W-1:0] pair_r;
  logic quad_valid_r;
  logic quad_last_r;
  logic [SUM_W-1:0] quad_r;
  logic first_r;
  logic [SUM_W-1:0] acc_r;
  logic sum_valid_r;

  // SQUARES
  for (genvar position = 0; position < PASS_WIDTH; position++) begin : g_square
    skr_mult_pipe #(
        .A_W    (IN_W),
        .B_W    (IN_W),
        .SLICE_W(8)
    ) u_square (
        .i_clk  (i_clk),
        .i_rst_n(i_rst_n),
        .i_flush(i_flush),
        .i_valid(i_valid),
        .i_a    (i_value[position]),
        .i_b    (i_value[position]),
        .o_valid(square_valid[position]),
        .o_p    (square[position])
    );
  end

  always_ff @(posedge i_clk) begin
    if (i_valid) last_r[0] <= i_last;
    last_r[1] <= last_r[0];
  end

  // ADDER TREE
  always_ff @(posedge i_clk) begin
    if (square_valid[0]) begin
      pair_r[0]   <= SUM_W'(square[0]) + SUM_W'(square[1]);
      pair_r[1]   <= SUM_W'(square[2]) + SUM_W'(square[3]);
      pair_last_r <= last_r[1];
    end
    if (pair_valid_r) begin
      quad_r      <= pair_r[0] + pair_r[1];
      quad_last_r <= pair_last_r;
    end
    if (quad_valid_r) acc_r <= (first_r ? '0 : acc_r) + quad_r;
  end

  // ACCUMULATOR
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      pair_valid_r <= 1'b0;
      quad_valid_r <= 1'b0;
      first_r      <= 1'b1;
      sum_valid_r  <= 1'b0;
    end else begin
      pair_valid_r <= square_valid[0];
      quad_valid_r <= pair_valid_r;
      sum_valid_r  <= quad_valid_r && quad_last_r;
      if (quad_valid_r) first_r <= quad_last_r;
    end
  end

  assign o_valid = sum_valid_r;
  assign o_sum   = acc_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  a_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
      quad_valid_r && !first_r |-> {1'b0, acc_r} + (SUM_W + 1)'(quad_r) < (SUM_W + 1)'(1) << SUM_W)
  else $error("skr_desc_sumsq: sum beyond %0d bits", SUM_W);

  a_input_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush) i_valid |-> !$isunknown(
      {i_value, i_last}
  ))
  else $error("skr_desc_sumsq: unknown input");
`endif

endmodule
