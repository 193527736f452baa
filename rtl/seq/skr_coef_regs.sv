// Kernel coefficient banks, staged and working copies, with running kernel sums.
module skr_coef_regs
  import skr_pkg::*;
#(
    localparam int unsigned BANK_W  = $clog2(NUM_BANKS),
    localparam int unsigned SCALE_W = $clog2(NUM_SCALES),
    localparam int unsigned TAP_W   = $clog2(TAPS_HALF)
) (
    input  logic                         i_clk,
    input  logic                         i_rst_n,
    input  logic         [   BANK_W-1:0] i_bank,
    input  logic         [  SCALE_W-1:0] i_scale,
    input  logic         [    TAP_W-1:0] i_tap,
    input  logic                         i_wr_en,
    input  coef_t                        i_wdata,
    input  logic         [          2:0] i_wstrb,
    output logic         [         31:0] o_rdata,
    input  logic                         i_capture,
    output logic         [NUM_BANKS-1:0] o_staged_ok,
    output kernel_bank_t [NUM_BANKS-1:0] o_kernels
);

  // A kernel sum is below 2^21 because c0 has 17 bits and c1 to c15 have 16.
  localparam int unsigned SUM_W = 21;
  localparam int unsigned TAP_OTHER_W = 16;

  kernel_bank_t [NUM_BANKS-1:0]                            staged_r;
  kernel_bank_t [NUM_BANKS-1:0]                            working_r;
  logic         [NUM_BANKS-1:0][NUM_SCALES-1:0][SUM_W-1:0] sum_r;
  coef_t                                                   old_coef;
  coef_t                                                   new_coef;
  logic         [    SUM_W-1:0]                            old_term;
  logic         [    SUM_W-1:0]                            new_term;
  logic         [    SUM_W-1:0]                            sum_nxt;
  logic         [    SUM_W-1:0]                            old_sum;
  coef_t                                                   byte_mask;

  // WRITE MERGE
  // Loops with fixed indices select the entry, so scales 6 and 7 read 0.
  always_comb begin
    old_coef = '0;
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      for (int scale = 0; scale < NUM_SCALES; scale++) begin
        if (32'(i_bank) == bank && 32'(i_scale) == scale) begin
          old_coef = staged_r[bank][scale][i_tap];
        end
      end
    end
  end

  assign byte_mask = {i_wstrb[2], {8{i_wstrb[1]}}, {8{i_wstrb[0]}}};

  always_comb begin
    coef_t merged;
    merged = (old_coef & ~byte_mask) | (i_wdata & byte_mask);
    if (i_tap == '0) new_coef = merged;
    else new_coef = coef_t'(merged[TAP_OTHER_W-1:0]);
  end

  // RUNNING SUM
  // Each sum follows its staged kernel one write at a time, so the check at a
  // frame begin needs no adder tree. The sum is updated one clock after the
  // write to keep the address decode and the add in separate clocks. APB
  // needs two clocks a transfer, so no start can be checked in between.
  logic               pend_r;
  logic [ BANK_W-1:0] pend_bank_r;
  logic [SCALE_W-1:0] pend_scale_r;
  logic [  SUM_W-1:0] old_term_r;
  logic [  SUM_W-1:0] new_term_r;

  always_comb begin
    if (i_tap == '0) begin
      old_term = SUM_W'(old_coef);
      new_term = SUM_W'(new_coef);
    end else begin
      old_term = SUM_W'(old_coef) << 1;
      new_term = SUM_W'(new_coef) << 1;
    end
  end

  always_comb begin
    old_sum = '0;
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      for (int scale = 0; scale < NUM_SCALES; scale++) begin
        if (32'(pend_bank_r) == bank && 32'(pend_scale_r) == scale) old_sum = sum_r[bank][scale];
      end
    end
    sum_nxt = old_sum - old_term_r + new_term_r;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      staged_r <= '0;
    end else if (i_wr_en) begin
      for (int bank = 0; bank < NUM_BANKS; bank++) begin
        for (int scale = 0; scale < NUM_SCALES; scale++) begin
          if (32'(i_bank) == bank && 32'(i_scale) == scale) begin
            staged_r[bank][scale][i_tap] <= new_coef;
          end
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pend_r       <= 1'b0;
      pend_bank_r  <= '0;
      pend_scale_r <= '0;
      old_term_r   <= '0;
      new_term_r   <= '0;
    end else begin
      pend_r <= i_wr_en;
      if (i_wr_en) begin
        pend_bank_r  <= i_bank;
        pend_scale_r <= i_scale;
        old_term_r   <= old_term;
        new_term_r   <= new_term;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sum_r <= '0;
    end else if (pend_r) begin
      for (int bank = 0; bank < NUM_BANKS; bank++) begin
        for (int scale = 0; scale < NUM_SCALES; scale++) begin
          if (32'(pend_bank_r) == bank && 32'(pend_scale_r) == scale) sum_r[bank][scale] <= sum_nxt;
        end
      end
    end
  end

  always_comb begin
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      o_staged_ok[bank] = !pend_r;
      for (int scale = 0; scale < NUM_SCALES; scale++) begin
        if (sum_r[bank][scale] != SUM_W'(KERNEL_SUM)) o_staged_ok[bank] = 1'b0;
      end
    end
  end

  // WORKING COPY
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) working_r <= '0;
    else if (i_capture) working_r <= staged_r;
  end

  assign o_kernels = working_r;
  assign o_rdata   = 32'(old_coef);

  // ASSERTIONS
`ifndef SYNTHESIS
  function automatic logic [SUM_W-1:0] full_sum(input kernel_t kernel);
    logic [SUM_W-1:0] sum;
    sum = SUM_W'(kernel[0]);
    for (int tap = 1; tap < TAPS_HALF; tap++) sum += SUM_W'(kernel[tap]) << 1;
    return sum;
  endfunction

  for (genvar bank = 0; bank < NUM_BANKS; bank++) begin : g_bank_check
    for (genvar scale = 0; scale < NUM_SCALES; scale++) begin : g_scale_check
      a_sum_tracks :
      assert property (@(posedge i_clk) disable iff (!i_rst_n) !pend_r && !i_wr_en |-> sum_r[bank][scale] == full_sum(
          staged_r[bank][scale]
      ))
      else $error("skr_coef_regs: running sum of bank %0d scale %0d is wrong", bank, scale);
    end
  end

  a_write_spacing :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_wr_en |=> !i_wr_en)
  else $error("skr_coef_regs: coefficient writes in consecutive clocks");

  a_scale_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_wr_en |-> 32'(i_scale) < NUM_SCALES)
  else $error("skr_coef_regs: write to a scale past the bank");
`endif

endmodule
