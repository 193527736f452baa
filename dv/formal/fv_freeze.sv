// Proof environment of skr_freeze: free requests and resets.
module fv_freeze #(
    parameter int unsigned NUM_REQ    = 3,
    parameter int unsigned NUM_COPIES = 4
) (
    input logic               i_clk,
    input logic               i_rst_n,
    input logic [NUM_REQ-1:0] i_req
);

  // RESET
  logic init_r = 1'b1;

  always_ff @(posedge i_clk) init_r <= 1'b0;

  always_comb begin
    if (init_r) assume (!i_rst_n);
  end

  // DESIGN
  logic [NUM_COPIES-1:0] freeze;

  skr_freeze #(
      .NUM_REQ   (NUM_REQ),
      .NUM_COPIES(NUM_COPIES)
  ) u_freeze (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .i_req   (i_req),
      .o_freeze(freeze)
  );

  // PROPERTIES
  skr_freeze_props #(
      .NUM_REQ   (NUM_REQ),
      .NUM_COPIES(NUM_COPIES)
  ) u_props (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .i_req   (i_req),
      .i_freeze(freeze)
  );

endmodule
