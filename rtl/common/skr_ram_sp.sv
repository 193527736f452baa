// One-port RAM, flops up to 4,096 bits and ASAP7 fakeram macros above.
module skr_ram_sp #(
    parameter  int unsigned DEPTH  = 256,
    parameter  int unsigned WIDTH  = 32,
    localparam int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic              i_clk,
    input  logic              i_en,
    input  logic              i_we,
    input  logic [ADDR_W-1:0] i_addr,
    input  logic [ WIDTH-1:0] i_wdata,
    output logic [ WIDTH-1:0] o_rdata
);

  // MACRO CHOICE
  localparam int unsigned FLOP_BITS = 4096;
  localparam int unsigned NUM_SHAPES = 9;

  typedef enum int unsigned {
    SHAPE_256X256 = 0,
    SHAPE_64X256  = 1,
    SHAPE_2048X39 = 2,
    SHAPE_256X32  = 3,
    SHAPE_256X34  = 4,
    SHAPE_128X64  = 5,
    SHAPE_64X21   = 6,
    SHAPE_64X25   = 7,
    SHAPE_64X28   = 8
  } shape_e;

  function automatic int unsigned shape_depth(input int unsigned shape);
    case (shape)
      SHAPE_256X256: return 256;
      SHAPE_64X256:  return 64;
      SHAPE_2048X39: return 2048;
      SHAPE_256X32:  return 256;
      SHAPE_256X34:  return 256;
      SHAPE_128X64:  return 128;
      default:       return 64;
    endcase
  endfunction

  function automatic int unsigned shape_width(input int unsigned shape);
    case (shape)
      SHAPE_256X256: return 256;
      SHAPE_64X256:  return 256;
      SHAPE_2048X39: return 39;
      SHAPE_256X32:  return 32;
      SHAPE_256X34:  return 34;
      SHAPE_128X64:  return 64;
      SHAPE_64X21:   return 21;
      SHAPE_64X25:   return 25;
      default:       return 28;
    endcase
  endfunction

  // Macro areas in um2 from the PDK's Liberty files, scaled by 1,000.
  function automatic longint unsigned shape_area(input int unsigned shape);
    case (shape)
      SHAPE_256X256: return 2751883;
      SHAPE_64X256:  return 1517411;
      SHAPE_2048X39: return 3353857;
      SHAPE_256X32:  return 343985;
      SHAPE_256X34:  return 365484;
      SHAPE_128X64:  return 343985;
      SHAPE_64X21:   return 56435;
      SHAPE_64X25:   return 67185;
      default:       return 75247;
    endcase
  endfunction

  function automatic longint unsigned shape_cost(input int unsigned shape);
    longint unsigned rows;
    longint unsigned cols;
    longint unsigned tile_depth;
    longint unsigned tile_width;
    tile_depth = 64'(shape_depth(shape));
    tile_width = 64'(shape_width(shape));
    rows = (64'(DEPTH) + tile_depth - 1) / tile_depth;
    cols = (64'(WIDTH) + tile_width - 1) / tile_width;
    return rows * cols * shape_area(shape);
  endfunction

  function automatic int unsigned best_shape();
    int unsigned best;
    best = 0;
    for (int unsigned shape = 1; shape < NUM_SHAPES; shape++) begin
      if (shape_cost(shape) < shape_cost(best)) best = shape;
    end
    return best;
  endfunction

  localparam int unsigned SHAPE = best_shape();
  localparam int unsigned TILE_DEPTH = shape_depth(SHAPE);
  localparam int unsigned TILE_WIDTH = shape_width(SHAPE);
  localparam int unsigned TILE_ADDR_W = $clog2(TILE_DEPTH);
  localparam int unsigned TILE_ROWS = (DEPTH + TILE_DEPTH - 1) / TILE_DEPTH;
  localparam int unsigned TILE_COLS = (WIDTH + TILE_WIDTH - 1) / TILE_WIDTH;
  localparam int unsigned ROW_SEL_W = (TILE_ROWS > 1) ? $clog2(TILE_ROWS) : 1;

  if (DEPTH * WIDTH <= FLOP_BITS) begin : g_flops

    // FLOP ARRAY
    logic [WIDTH-1:0] mem[DEPTH];
    logic [WIDTH-1:0] rdata_r;

    always_ff @(posedge i_clk) begin
      if (i_en && i_we) mem[i_addr] <= i_wdata;
      if (i_en && !i_we) rdata_r <= mem[i_addr];
    end

    assign o_rdata = rdata_r;

  end else begin : g_macros

    // TILES
    localparam int unsigned PAD_WIDTH = TILE_COLS * TILE_WIDTH;

    logic [TILE_ADDR_W-1:0] tile_addr;
    logic [  ROW_SEL_W-1:0] row_sel;
    logic [  ROW_SEL_W-1:0] row_sel_r;
    logic [  PAD_WIDTH-1:0] wdata_pad;
    logic [  PAD_WIDTH-1:0] rdata_row [TILE_ROWS];

    assign tile_addr = i_addr[TILE_ADDR_W-1:0];
    assign wdata_pad = PAD_WIDTH'(i_wdata);

    if (TILE_ROWS > 1) begin : g_row_sel
      assign row_sel = ROW_SEL_W'(i_addr >> TILE_ADDR_W);
    end else begin : g_one_row
      assign row_sel = '0;
    end

    // The row of the last read steers the output, so read data holds across writes.
    always_ff @(posedge i_clk) begin
      if (i_en && !i_we) row_sel_r <= row_sel;
    end

    for (genvar row = 0; row < TILE_ROWS; row++) begin : g_row
      logic tile_en;

      assign tile_en = i_en && (row_sel == ROW_SEL_W'(row));

      for (genvar col = 0; col < TILE_COLS; col++) begin : g_col
        logic [TILE_WIDTH-1:0] tile_wdata;
        logic [TILE_WIDTH-1:0] tile_rdata;

        assign tile_wdata = wdata_pad[col*TILE_WIDTH+:TILE_WIDTH];
        assign rdata_row[row][col*TILE_WIDTH+:TILE_WIDTH] = tile_rdata;

        case (SHAPE)
          SHAPE_256X256: begin : g_256x256
            fakeram7_256x256 u_macro (
                .clk    (i_clk),
                .ce_in  (tile_en),
                .we_in  (i_we),
                .addr_in(tile_addr),
                .wd_in  (tile_wdata),
                .rd_out (tile_rdata)
            );
          end
          SHAPE_64X256: begin : g_64x256
            fakeram7_64x256 u_macro (
                .clk    (i_clk),
                .ce_in  (tile_en),
                .we_in  (i_we),
                .addr_in(tile_addr),
                .wd_in  (tile_wdata),
                .rd_out (tile_rdata)
            );
          end
          SHAPE_2048X39: begin : g_2048x39
            fakeram7_2048x39 u_macro (
                .clk    (i_clk),
                .ce_in  (tile_en),
                .we_in  (i_we),
                .addr_in(tile_addr),
                .wd_in  (tile_wdata),
                .rd_out (tile_rdata)
            );
          end
          SHAPE_256X32: begin : g_256x32
            fakeram7_256x32 u_macro (
                .clk    (i_clk),
                .ce_in  (tile_en),
                .we_in  (i_we),
                .addr_in(tile_addr),
                .wd_in  (tile_wdata),
                .rd_out (tile_rdata)
            );
          end
          SHAPE_256X34: begin : g_256x34
            fakeram7_256x34 u_macro (
                .clk    (i_clk),
                .ce_in  (tile_en),
                .we_in  (i_we),
                .addr_in(tile_addr),
                .wd_in  (tile_wdata),
                .rd_out (tile_rdata)
            );
          end
          SHAPE_128X64: begin : g_128x64
            fakeram7_128x64 u_macro (
                .clk    (i_clk),
                .ce_in  (tile_en),
                .we_in  (i_we),
                .addr_in(tile_addr),
                .wd_in  (tile_wdata),
                .rd_out (tile_rdata)
            );
          end
          SHAPE_64X21: begin : g_64x21
            fakeram7_64x21 u_macro (
                .clk    (i_clk),
                .ce_in  (tile_en),
                .we_in  (i_we),
                .addr_in(tile_addr),
                .wd_in  (tile_wdata),
                .rd_out (tile_rdata)
            );
          end
          SHAPE_64X25: begin : g_64x25
            fakeram7_64x25 u_macro (
                .clk    (i_clk),
                .ce_in  (tile_en),
                .we_in  (i_we),
                .addr_in(tile_addr),
                .wd_in  (tile_wdata),
                .rd_out (tile_rdata)
            );
          end
          default:
          begin : g_64x28
            fakeram7_64x28 u_macro (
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
    assign o_rdata = rdata_row[row_sel_r][WIDTH-1:0];

  end

  // ASSERTIONS
`ifndef SYNTHESIS
  initial begin
    assert (DEPTH >= 2)
    else $error("skr_ram_sp: DEPTH must be at least 2");
  end

  property p_addr_in_range;
    @(posedge i_clk) i_en |-> (32'(i_addr) < DEPTH);
  endproperty

  a_addr_in_range :
  assert property (p_addr_in_range)
  else $error("skr_ram_sp: address out of range");
`endif

endmodule
