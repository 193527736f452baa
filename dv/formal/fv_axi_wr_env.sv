// Reset and write subordinate of the writer and write arbiter proofs.
module fv_axi_wr_env #(
    parameter bit COUNT_OPEN = 1'b1  // count open bursts here rather than take the caller's
) (
    input  logic i_clk,
    input  logic i_rst_n,
    input  logic i_aw_take,
    input  logic i_w_end,
    input  logic i_w_ready,
    input  logic i_b_valid,
    input  logic i_w_open,   // a burst whose address was taken still wants beats
    input  logic i_b_open,   // a burst has both its address and its last beat taken
    output logic o_init
);

  // RESET
  logic init_r = 1'b1;

  always_ff @(posedge i_clk) init_r <= 1'b0;

  assign o_init = init_r;

  always_comb begin
    if (init_r) assume (!i_rst_n);
  end

  // OPEN BURSTS
  logic b_allowed;

  if (COUNT_OPEN) begin : g_count
    logic [4:0] aw_open_r;  // bursts with the address taken and no response
    logic [4:0] w_open_r;  // bursts with the last beat taken and no response

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        aw_open_r <= '0;
        w_open_r  <= '0;
      end else begin
        aw_open_r <= aw_open_r + 5'(i_aw_take) - 5'(i_b_valid);
        w_open_r  <= w_open_r + 5'(i_w_end) - 5'(i_b_valid);
      end
    end

    assign b_allowed = i_b_open && (aw_open_r != '0) && (w_open_r != '0);
  end else begin : g_model
    assign b_allowed = i_b_open;
  end

  // SUBORDINATE
  // Beats go only to a burst whose address was taken, as the write arbiter routes them,
  // and a response comes only after the burst's address and last beat.
  always_comb begin
    if (i_rst_n) begin
      if (i_w_ready) assume (i_w_open);
      if (i_b_valid) assume (b_allowed);
    end
  end

endmodule
