// Stand-in for the two-port RAM wrapper in proofs, with its read timing and rules of use.
module skr_ram_1r1w #(
    parameter  int unsigned DEPTH  = 64,
    parameter  int unsigned WIDTH  = 64,
    localparam int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic              i_clk,
    input  logic              i_rst_n,
    input  logic              i_rd_en,
    input  logic [ADDR_W-1:0] i_rd_addr,
    output logic [ WIDTH-1:0] o_rd_data,
    input  logic              i_wr_en,
    input  logic [ADDR_W-1:0] i_wr_addr,
    input  logic [ WIDTH-1:0] i_wr_data
);

  logic [WIDTH-1:0] mem          [DEPTH];
  logic [WIDTH-1:0] rd_data_r;
  logic             unused_reset;

  assign unused_reset = i_rst_n;

  always_ff @(posedge i_clk) begin
    if (i_wr_en) mem[i_wr_addr] <= i_wr_data;
    if (i_rd_en) rd_data_r <= mem[i_rd_addr];
  end

  assign o_rd_data = rd_data_r;

  // RULES OF USE
  // The checks start in the second clock, when the user has left its first reset clock.
  logic armed_r = 1'b0;

  always_ff @(posedge i_clk) armed_r <= 1'b1;

  always_ff @(posedge i_clk) begin
    if (armed_r && i_rd_en) assert (32'(i_rd_addr) < DEPTH);
    if (armed_r && i_wr_en) assert (32'(i_wr_addr) < DEPTH);
    if (armed_r) assert (!(i_rd_en && i_wr_en && (i_rd_addr == i_wr_addr)));
  end

endmodule
