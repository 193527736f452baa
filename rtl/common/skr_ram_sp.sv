// One-port RAM, flops up to 4,096 bits and ASAP7 fakeram macros above.
module skr_ram_sp
  import skr_ram_pkg::*;
#(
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

  // TILING
  localparam shape_e SHAPE = choose_shape(DEPTH, WIDTH, 1'b0);
  localparam int unsigned TILE_DEPTH = shape_depth(SHAPE);
  localparam int unsigned TILE_WIDTH = shape_width(SHAPE);
  localparam int unsigned TILE_ADDR_W = $clog2(TILE_DEPTH);
  localparam int unsigned TILE_ROWS = tile_rows(SHAPE, DEPTH);
  localparam int unsigned TILE_COLS = tile_cols(SHAPE, WIDTH);
  localparam int unsigned PAD_WIDTH = TILE_COLS * TILE_WIDTH;

  if (DEPTH * WIDTH <= FLOP_BITS) begin : g_flops

    // FLOP ARRAY
    logic [WIDTH-1:0] mem[DEPTH];
    logic [WIDTH-1:0] rdata_r;
    logic unused_reset;

    always_ff @(posedge i_clk) begin
      if (i_en && i_we) mem[i_addr] <= i_wdata;
      if (i_en && !i_we) rdata_r <= (32'(i_addr) < DEPTH) ? mem[i_addr] : '0;
    end

    assign o_rdata = rdata_r;
    assign unused_reset = i_rst_n;

  end else begin : g_macros

    logic [TILE_ADDR_W-1:0] tile_addr;
    logic [  TILE_ROWS-1:0] row_hit;
    logic [  PAD_WIDTH-1:0] wdata_pad;
    logic [  PAD_WIDTH-1:0] rdata_row [TILE_ROWS];

    assign tile_addr = TILE_ADDR_W'(i_addr);
    assign wdata_pad = PAD_WIDTH'(i_wdata);

    // An address past the last row selects no row.
    always_comb begin
      for (int row = 0; row < TILE_ROWS; row++) begin
        row_hit[row] = (TILE_ROWS == 1) || (32'(i_addr) >> TILE_ADDR_W == row);
      end
    end

    for (genvar row = 0; row < TILE_ROWS; row++) begin : g_row
      logic tile_en;

      assign tile_en = i_en && row_hit[row];

      for (genvar col = 0; col < TILE_COLS; col++) begin : g_col
        logic [TILE_WIDTH-1:0] tile_wdata;
        logic [TILE_WIDTH-1:0] tile_rdata;

        assign tile_wdata = wdata_pad[col*TILE_WIDTH+:TILE_WIDTH];
        assign rdata_row[row][col*TILE_WIDTH+:TILE_WIDTH] = tile_rdata;

        case (SHAPE)
          FAKERAM7_2048X39: begin : g_2048x39
            fakeram7_2048x39 u_macro (
                .clk    (i_clk),
                .ce_in  (tile_en),
                .we_in  (i_we),
                .addr_in(tile_addr),
                .wd_in  (tile_wdata),
                .rd_out (tile_rdata)
            );
          end
          FAKERAM7_256X256: begin : g_256x256
            fakeram7_256x256 u_macro (
                .clk    (i_clk),
                .ce_in  (tile_en),
                .we_in  (i_we),
                .addr_in(tile_addr),
                .wd_in  (tile_wdata),
                .rd_out (tile_rdata)
            );
          end
          FAKERAM7_64X256: begin : g_64x256
            fakeram7_64x256 u_macro (
                .clk    (i_clk),
                .ce_in  (tile_en),
                .we_in  (i_we),
                .addr_in(tile_addr),
                .wd_in  (tile_wdata),
                .rd_out (tile_rdata)
            );
          end
          FAKERAM_256X128: begin : g_256x128
            fakeram_256x128 u_macro (
                .clk    (i_clk),
                .ce_in  (tile_en),
                .we_in  (i_we),
                .addr_in(tile_addr),
                .wd_in  (tile_wdata),
                .rd_out (tile_rdata)
            );
          end
          FAKERAM_256X64: begin : g_256x64
            fakeram_256x64 u_macro (
                .clk    (i_clk),
                .ce_in  (tile_en),
                .we_in  (i_we),
                .addr_in(tile_addr),
                .wd_in  (tile_wdata),
                .rd_out (tile_rdata)
            );
          end
          FAKERAM7_256X34: begin : g_256x34
            fakeram7_256x34 u_macro (
                .clk    (i_clk),
                .ce_in  (tile_en),
                .we_in  (i_we),
                .addr_in(tile_addr),
                .wd_in  (tile_wdata),
                .rd_out (tile_rdata)
            );
          end
          FAKERAM7_256X32: begin : g_256x32
            fakeram7_256x32 u_macro (
                .clk    (i_clk),
                .ce_in  (tile_en),
                .we_in  (i_we),
                .addr_in(tile_addr),
                .wd_in  (tile_wdata),
                .rd_out (tile_rdata)
            );
          end
          FAKERAM7_128X64: begin : g_128x64
            fakeram7_128x64 u_macro (
                .clk    (i_clk),
                .ce_in  (tile_en),
                .we_in  (i_we),
                .addr_in(tile_addr),
                .wd_in  (tile_wdata),
                .rd_out (tile_rdata)
            );
          end
          FAKERAM_512X8: begin : g_512x8
            fakeram_512x8 u_macro (
                .clk    (i_clk),
                .ce_in  (tile_en),
                .we_in  (i_we),
                .addr_in(tile_addr),
                .wd_in  (tile_wdata),
                .rd_out (tile_rdata)
            );
          end
          FAKERAM7_64X28: begin : g_64x28
            fakeram7_64x28 u_macro (
                .clk    (i_clk),
                .ce_in  (tile_en),
                .we_in  (i_we),
                .addr_in(tile_addr),
                .wd_in  (tile_wdata),
                .rd_out (tile_rdata)
            );
          end
          FAKERAM7_64X25: begin : g_64x25
            fakeram7_64x25 u_macro (
                .clk    (i_clk),
                .ce_in  (tile_en),
                .we_in  (i_we),
                .addr_in(tile_addr),
                .wd_in  (tile_wdata),
                .rd_out (tile_rdata)
            );
          end
          FAKERAM_32X46: begin : g_32x46
            fakeram_32x46 u_macro (
                .clk    (i_clk),
                .ce_in  (tile_en),
                .we_in  (i_we),
                .addr_in(tile_addr),
                .wd_in  (tile_wdata),
                .rd_out (tile_rdata)
            );
          end
          FAKERAM_64X22: begin : g_64x22
            fakeram_64x22 u_macro (
                .clk    (i_clk),
                .ce_in  (tile_en),
                .we_in  (i_we),
                .addr_in(tile_addr),
                .wd_in  (tile_wdata),
                .rd_out (tile_rdata)
            );
          end
          FAKERAM7_64X21: begin : g_64x21
            fakeram7_64x21 u_macro (
                .clk    (i_clk),
                .ce_in  (tile_en),
                .we_in  (i_we),
                .addr_in(tile_addr),
                .wd_in  (tile_wdata),
                .rd_out (tile_rdata)
            );
          end
          default:
          begin : g_64x20
            fakeram_64x20 u_macro (
                .clk    (i_clk),
                .ce_in  (tile_en),
                .we_in  (i_we),
                .addr_in(tile_addr),
                .wd_in  (tile_wdata),
                .rd_out (tile_rdata)
            );
          end
        endcase
      end
    end

    // OUTPUT
    if (TILE_ROWS == 1) begin : g_one_row

      logic unused_reset;

      assign o_rdata = rdata_row[0][WIDTH-1:0];
      assign unused_reset = i_rst_n;

    end else begin : g_row_select

      // The row of the last read steers the output, so read data holds across
      // writes. It is reset, which makes the output zero until the first read.
      logic [TILE_ROWS-1:0] rd_row_r;
      logic [PAD_WIDTH-1:0] rdata_sel;

      always_ff @(posedge i_clk) begin
        if (!i_rst_n) rd_row_r <= '0;
        else if (i_en && !i_we) rd_row_r <= row_hit;
      end

      always_comb begin
        rdata_sel = '0;
        for (int row = 0; row < TILE_ROWS; row++) begin
          rdata_sel = rdata_sel | (rdata_row[row] & {PAD_WIDTH{rd_row_r[row]}});
        end
      end

      assign o_rdata = rdata_sel[WIDTH-1:0];

    end

  end

  // ASSERTIONS
  // Enables can come from unreset pipeline flops while reset is held, so the
  // checks start after reset.
`ifndef SYNTHESIS
  initial begin
    assert (DEPTH >= 2)
    else $error("skr_ram_sp: DEPTH must be at least 2");
  end

  a_addr_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_en |-> (32'(i_addr) < DEPTH))
  else $error("skr_ram_sp: address out of range");
`endif

endmodule
