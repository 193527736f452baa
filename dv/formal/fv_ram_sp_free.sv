// Stand-in for the one-port RAM wrapper in proofs of control, whose read data is left free.
module skr_ram_sp #(
    parameter  int unsigned DEPTH  = 256,
    parameter  int unsigned WIDTH  = 32,
    localparam int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic              i_clk,
    input  logic              i_rst_n,
    input  logic              i_en,
    input  logic              i_we,
    input  logic [ADDR_W-1:0] i_addr,
    input  logic [ WIDTH-1:0] i_wdata,
    output logic [ WIDTH-1:0] o_rdata
);

  // The proof leaves o_rdata undriven, so it takes any value in every clock.
  logic unused;

  assign unused = ^{i_clk, i_rst_n, i_en, i_we, i_addr, i_wdata};

endmodule
