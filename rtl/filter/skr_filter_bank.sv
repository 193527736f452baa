// Six-scale Gaussian filter bank, two columns per clock, vertical pass then horizontal.
module skr_filter_bank
  import skr_pkg::*;
  import skr_filter_pkg::*;
(
    input  logic         i_clk,
    input  logic         i_rst_n,
    input  logic         i_flush,
    input  logic         i_freeze,
    input  kernel_bank_t i_kernels,
    input  logic         i_pix_valid,
    input  pix_pair_t    i_pix,
    output logic         o_g_valid,
    output gauss_pair_t  o_g,
    output logic         o_idle
);

  kernel_bank_t kernels_r;
  logic         vert_valid;
  filter_tag_t  vert_tag;
  scale_pair_t  vert_v;
  logic         vert_idle;
  logic         horz_idle;

  // KERNEL COPY
  // The bank is registered next to the multipliers, so that a kernel input costs no part
  // of a multiply stage. It is static during a pass, and a sample reaches the first
  // multiply four clocks after it enters, so the one-clock lag is never seen.
  always_ff @(posedge i_clk) begin
    if (!i_freeze) kernels_r <= i_kernels;
  end

  // VERTICAL PASS
  skr_filter_vert u_vert (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_flush    (i_flush),
      .i_freeze   (i_freeze),
      .i_kernels  (kernels_r),
      .i_pix_valid(i_pix_valid),
      .i_pix      (i_pix),
      .o_valid    (vert_valid),
      .o_tag      (vert_tag),
      .o_v        (vert_v),
      .o_idle     (vert_idle)
  );

  // HORIZONTAL PASS
  skr_filter_horz u_horz (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_flush  (i_flush),
      .i_freeze (i_freeze),
      .i_kernels(kernels_r),
      .i_valid  (vert_valid),
      .i_tag    (vert_tag),
      .i_v      (vert_v),
      .o_g_valid(o_g_valid),
      .o_g      (o_g),
      .o_idle   (horz_idle)
  );

  assign o_idle = vert_idle && horz_idle;

  // ASSERTIONS
`ifndef SYNTHESIS
  logic [NUM_SCALES-1:0] kernel_ok;

  for (genvar scale = 0; scale < NUM_SCALES; scale++) begin : g_kernel_sum
    always_comb begin
      int unsigned sum;
      sum = 32'(i_kernels[scale][0]);
      for (int tap = 1; tap < TAPS_HALF; tap++) sum += 2 * 32'(i_kernels[scale][tap]);
      kernel_ok[scale] = (sum == KERNEL_SUM);
    end
  end

  a_kernel_sum :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush) i_pix_valid |-> &kernel_ok)
  else $error("skr_filter_bank: a kernel does not sum to 65,536");

  a_kernels_static :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush) !o_idle |-> $stable(
      i_kernels
  ))
  else $error("skr_filter_bank: kernels changed while samples were in the pipeline");

  a_idle_means_empty :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush) o_idle |-> !o_g_valid)
  else $error("skr_filter_bank: idle with a valid output");
`endif

endmodule
