// Two-port RAM with one read and one write port, flops or ASAP7 fakeregfile_32x46 macros.
module skr_ram_1r1w
  import skr_ram_pkg::*;
#(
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

  // TILING
  localparam shape_e SHAPE = choose_shape(DEPTH, WIDTH, 1'b1);
  localparam int unsigned TILE_DEPTH = shape_depth(SHAPE);
  localparam int unsigned TILE_WIDTH = shape_width(SHAPE);
  localparam int unsigned TILE_ADDR_W = $clog2(TILE_DEPTH);
  localparam int unsigned TILE_ROWS = tile_rows(SHAPE, DEPTH);
  localparam int unsigned TILE_COLS = tile_cols(SHAPE, WIDTH);
  localparam int unsigned PAD_WIDTH = TILE_COLS * TILE_WIDTH;

  if (DEPTH * WIDTH <= FLOP_BITS) begin : g_flops

    // FLOP ARRAY
    logic [WIDTH-1:0] mem[DEPTH];
    logic [WIDTH-1:0] rd_data_r;
    logic unused_reset;

    always_ff @(posedge i_clk) begin
      if (i_wr_en) mem[i_wr_addr] <= i_wr_data;
      if (i_rd_en) rd_data_r <= (32'(i_rd_addr) < DEPTH) ? mem[i_rd_addr] : '0;
    end

    assign o_rd_data = rd_data_r;
    assign unused_reset = i_rst_n;

  end else begin : g_macros

    logic [TILE_ADDR_W-1:0] rd_tile_addr;
    logic [TILE_ADDR_W-1:0] wr_tile_addr;
    logic [  TILE_ROWS-1:0] rd_row_hit;
    logic [  TILE_ROWS-1:0] wr_row_hit;
    logic [  PAD_WIDTH-1:0] wr_data_pad;
    logic [  PAD_WIDTH-1:0] rd_data_row  [TILE_ROWS];

    assign rd_tile_addr = TILE_ADDR_W'(i_rd_addr);
    assign wr_tile_addr = TILE_ADDR_W'(i_wr_addr);
    assign wr_data_pad  = PAD_WIDTH'(i_wr_data);

    // An address past the last row selects no row.
    always_comb begin
      for (int row = 0; row < TILE_ROWS; row++) begin
        rd_row_hit[row] = (TILE_ROWS == 1) || (32'(i_rd_addr) >> TILE_ADDR_W == row);
        wr_row_hit[row] = (TILE_ROWS == 1) || (32'(i_wr_addr) >> TILE_ADDR_W == row);
      end
    end

    for (genvar row = 0; row < TILE_ROWS; row++) begin : g_row
      logic tile_rd_en;
      logic tile_wr_en;

      assign tile_rd_en = i_rd_en && rd_row_hit[row];
      assign tile_wr_en = i_wr_en && wr_row_hit[row];

      for (genvar col = 0; col < TILE_COLS; col++) begin : g_col
        logic [TILE_WIDTH-1:0] tile_wr_data;
        logic [TILE_WIDTH-1:0] tile_rd_data;

        assign tile_wr_data = wr_data_pad[col*TILE_WIDTH+:TILE_WIDTH];
        assign rd_data_row[row][col*TILE_WIDTH+:TILE_WIDTH] = tile_rd_data;

        fakeregfile_32x46 u_macro (
            .rclk     (i_clk),
            .ren_in   (tile_rd_en),
            .raddr_in (rd_tile_addr),
            .rdata_out(tile_rd_data),
            .wclk     (i_clk),
            .wen_in   (tile_wr_en),
            .waddr_in (wr_tile_addr),
            .wdata_in (tile_wr_data),
            .wmask_in ('1)
        );
      end
    end

    // OUTPUT
    if (TILE_ROWS == 1) begin : g_one_row

      logic unused_reset;

      assign o_rd_data = rd_data_row[0][WIDTH-1:0];
      assign unused_reset = i_rst_n;

    end else begin : g_row_select

      // The row register is reset, which makes the output zero until the first read.
      logic [TILE_ROWS-1:0] rd_row_r;
      logic [PAD_WIDTH-1:0] rd_data_sel;

      always_ff @(posedge i_clk) begin
        if (!i_rst_n) rd_row_r <= '0;
        else if (i_rd_en) rd_row_r <= rd_row_hit;
      end

      always_comb begin
        rd_data_sel = '0;
        for (int row = 0; row < TILE_ROWS; row++) begin
          rd_data_sel = rd_data_sel | (rd_data_row[row] & {PAD_WIDTH{rd_row_r[row]}});
        end
      end

      assign o_rd_data = rd_data_sel[WIDTH-1:0];

    end

  end

  // ASSERTIONS
  // Enables can come from unreset pipeline flops while reset is held, so the
  // checks start after reset.
`ifndef SYNTHESIS
  initial begin
    assert (DEPTH >= 2)
    else $error("skr_ram_1r1w: DEPTH must be at least 2");
  end

  a_rd_addr_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rd_en |-> (32'(i_rd_addr) < DEPTH))
  else $error("skr_ram_1r1w: read address out of range");

  a_wr_addr_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_wr_en |-> (32'(i_wr_addr) < DEPTH))
  else $error("skr_ram_1r1w: write address out of range");

  a_no_read_write_collision :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rd_en && i_wr_en |-> i_rd_addr != i_wr_addr)
  else $error("skr_ram_1r1w: read and write of one address in one clock");
`endif

endmodule
