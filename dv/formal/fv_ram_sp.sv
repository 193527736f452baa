// Stand-in for the one-port RAM wrapper in proofs, holding only the first few words.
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

  localparam int unsigned MODEL_DEPTH = 8;

  logic [WIDTH-1:0] mem     [MODEL_DEPTH];
  logic [WIDTH-1:0] rdata_r;
  logic [      2:0] word;

  assign word = 3'(i_addr);

  always_ff @(posedge i_clk) begin
    if (i_en && i_we) mem[word] <= i_wdata;
    if (i_en && !i_we) rdata_r <= mem[word];
  end

  assign o_rdata = rdata_r;

  // RULES OF USE
  // The proofs stage at most MODEL_DEPTH records, so every access must stay below it.
  always_comb begin
    if (i_rst_n && i_en) assert (32'(i_addr) < MODEL_DEPTH);
  end

endmodule
