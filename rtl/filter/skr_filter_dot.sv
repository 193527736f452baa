// One lane of one scale: sixteen folded taps, summed and rounded half up to 16 bits.
module skr_filter_dot
  import skr_pkg::*;
  import skr_filter_pkg::*;
(
    input  logic     i_clk,
    input  logic     i_rst_n,
    input  logic     i_flush,
    input  logic     i_freeze,
    input  logic     i_valid,
    // The centre tap is a sample, so its top bit is never read.
    // verilator lint_off UNUSEDSIGNAL
    input  tap_set_t i_taps,
    // verilator lint_on UNUSEDSIGNAL
    // Coefficients c1 to c15 are 16 bits wide, so their top bit is never read.
    // verilator lint_off UNUSEDSIGNAL
    input  kernel_t  i_kernel,
    // verilator lint_on UNUSEDSIGNAL
    output logic     o_valid,
    output pix_t     o_sum
);

  logic mul_valid_r;
  logic reduce_valid_r;
  logic sum_valid_r;

  acc_cs_t [TAPS_HALF-1:0] product_nxt;
  acc_cs_t [TAPS_HALF-1:0] product_r;
  acc_cs_t reduced_r;
  acc_cs_t rounded;
  pix_t sum_nxt;
  pix_t sum_r;

  // VALID PIPELINE
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      mul_valid_r    <= 1'b0;
      reduce_valid_r <= 1'b0;
      sum_valid_r    <= 1'b0;
    end else if (!i_freeze) begin
      mul_valid_r    <= i_valid;
      reduce_valid_r <= mul_valid_r;
      sum_valid_r    <= reduce_valid_r;
    end
  end

  // MULTIPLY
  // Products and their sum stay in carry-save form, so that only the last stage holds a
  // carry-propagate adder. Every product of a kernel that sums to 65,536 is below 2^32,
  // and so is the sum, so arithmetic modulo 2^32 is exact.
  assign product_nxt[0] = multiply_cs(i_kernel[0], i_taps[0][PIX_W-1:0]);

  for (genvar tap = 1; tap < TAPS_HALF; tap++) begin : g_tap
    assign product_nxt[tap] = multiply_cs(i_taps[tap], i_kernel[tap][PIX_W-1:0]);
  end

  always_ff @(posedge i_clk) begin
    if (!i_freeze && i_valid) product_r <= product_nxt;
  end

  // CARRY-SAVE SUM
  always_ff @(posedge i_clk) begin
    if (!i_freeze && mul_valid_r) reduced_r <= add_products(product_r);
  end

  // ROUNDING
  assign rounded = add_3to2(reduced_r.sum, reduced_r.carry, ROUND_HALF);
  assign sum_nxt = PIX_W'((rounded.sum + rounded.carry) >> ROUND_SHIFT);

  always_ff @(posedge i_clk) begin
    if (!i_freeze && reduce_valid_r) sum_r <= sum_nxt;
  end

  assign o_valid = sum_valid_r;
  assign o_sum   = sum_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  initial begin
    assert (TAPS_HALF == 16)
    else $error("skr_filter_dot: the carry-save sum takes exactly sixteen products");
  end

  a_sum_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush) o_valid |-> !$isunknown(
      o_sum
  ))
  else $error("skr_filter_dot: unknown sum");

  a_hold_on_freeze :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
      i_freeze && i_rst_n && !i_flush |=> $stable(
      o_valid
  ) && $stable(
      o_sum
  ))
  else $error("skr_filter_dot: output moved while frozen");
`endif

endmodule
