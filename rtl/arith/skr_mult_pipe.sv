// Unsigned multiplier in two register stages, partial products and then their sum.
module skr_mult_pipe #(
    parameter int unsigned A_W = 24,
    parameter int unsigned B_W = 24,
    parameter int unsigned SLICE_W = 8,
    parameter int unsigned P_W = A_W + B_W
) (
    input  logic           i_clk,
    input  logic           i_rst_n,
    input  logic           i_flush,
    input  logic           i_valid,
    input  logic [A_W-1:0] i_a,
    input  logic [B_W-1:0] i_b,
    output logic           o_valid,
    output logic [P_W-1:0] o_p
);

  localparam int unsigned SLICES = (B_W + SLICE_W - 1) / SLICE_W;
  localparam int unsigned PART_W = A_W + SLICE_W;

  typedef logic [PART_W-1:0] part_t;

  logic [SLICES*SLICE_W-1:0] b_wide;
  part_t [SLICES-1:0] part_nxt;
  part_t [SLICES-1:0] part_r;
  logic [P_W-1:0] sum_nxt;
  logic [P_W-1:0] sum_r;
  logic part_valid_r;
  logic sum_valid_r;

  // PARTIAL PRODUCTS
  assign b_wide = (SLICES * SLICE_W)'(i_b);

  always_comb begin
    for (int slice = 0; slice < SLICES; slice++) begin
      part_nxt[slice] = PART_W'(i_a) * PART_W'(b_wide[slice*SLICE_W+:SLICE_W]);
    end
  end

  // SUM
  always_comb begin
    sum_nxt = '0;
    for (int slice = 0; slice < SLICES; slice++) begin
      sum_nxt = sum_nxt + (P_W'(part_r[slice]) << (slice * SLICE_W));
    end
  end

  // REGISTERS
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      part_valid_r <= 1'b0;
      sum_valid_r  <= 1'b0;
    end else begin
      part_valid_r <= i_valid;
      sum_valid_r  <= part_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_valid) part_r <= part_nxt;
    if (part_valid_r) sum_r <= sum_nxt;
  end

  assign o_valid = sum_valid_r;
  assign o_p     = sum_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  a_product :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
      i_valid && i_rst_n && !i_flush |-> ##2 o_p == P_W'((A_W + B_W)'($past(
      i_a, 2
  )) * (A_W + B_W)'($past(
      i_b, 2
  ))))
  else $error("skr_mult_pipe: wrong product");

  a_output_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush) o_valid |-> !$isunknown(o_p))
  else $error("skr_mult_pipe: unknown product");
`endif

endmodule
