// Registered copy of the synchronous reset for the registers of one unit.
module skr_reset_reg (
    input  logic i_clk,
    input  logic i_rst_n,
    output logic o_rst_n
);

  // The copy has no reset of its own, as it takes the reset's value in the
  // first clock of every reset.
  logic rst_n_r;

  always_ff @(posedge i_clk) rst_n_r <= i_rst_n;

  assign o_rst_n = rst_n_r;

endmodule
