// Two-port RAM with one read and one write port, flops or ASAP7 fakeregfile macros.
module skr_ram_1r1w #(
    parameter  int unsigned DEPTH  = 64,
    parameter  int unsigned WIDTH  = 64,
    localparam int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic              i_clk,
    input  logic              i_rd_en,
    input  logic [ADDR_W-1:0] i_rd_addr,
    output logic [ WIDTH-1:0] o_rd_data,
    input  logic              i_wr_en,
    input  logic [ADDR_W-1:0] i_wr_addr,
    input  logic [ WIDTH-1:0] i_wr_data
);

  // MACRO CHOICE
  localparam int unsigned FLOP_BITS = 4096;
  localparam int unsigned NUM_SHAPES = 3;

  typedef enum int unsigned {
    SHAPE_128X64 = 0,
    SHAPE_64X64  = 1,
    SHAPE_32X46  = 2
  } shape_e;

  function automatic int unsigned shape_depth(input int unsigned shape);
    case (shape)
      SHAPE_128X64: return 128;
      SHAPE_64X64:  return 64;
      default:      return 32;
    endcase
  endfunction

  function automatic int unsigned shape_width(input int unsigned shape);
    case (shape)
      SHAPE_128X64: return 64;
      SHAPE_64X64:  return 64;
      default:      return 46;
    endcase
  endfunction

  // Macro areas in um2 from the PDK's Liberty files, scaled by 1,000.
  function automatic longint unsigned shape_area(input int unsigned shape);
    case (shape)
      SHAPE_128X64: return 275188;
      SHAPE_64X64:  return 229324;
      default:      return 82413;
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
    logic [WIDTH-1:0] rd_data_r;

    always_ff @(posedge i_clk) begin
      if (i_wr_en) mem[i_wr_addr] <= i_wr_data;
      if (i_rd_en) rd_data_r <= mem[i_rd_addr];
    end

    assign o_rd_data = rd_data_r;

  end else begin : g_macros

    // TILES
    localparam int unsigned PAD_WIDTH = TILE_COLS * TILE_WIDTH;

    logic [TILE_ADDR_W-1:0] rd_tile_addr;
    logic [TILE_ADDR_W-1:0] wr_tile_addr;
    logic [  ROW_SEL_W-1:0] rd_row;
    logic [  ROW_SEL_W-1:0] rd_row_r;
    logic [  ROW_SEL_W-1:0] wr_row;
    logic [  PAD_WIDTH-1:0] wr_data_pad;
    logic [  PAD_WIDTH-1:0] rd_data_row  [TILE_ROWS];

    assign rd_tile_addr = i_rd_addr[TILE_ADDR_W-1:0];
    assign wr_tile_addr = i_wr_addr[TILE_ADDR_W-1:0];
    assign wr_data_pad  = PAD_WIDTH'(i_wr_data);

    if (TILE_ROWS > 1) begin : g_row_sel
      assign rd_row = ROW_SEL_W'(i_rd_addr >> TILE_ADDR_W);
      assign wr_row = ROW_SEL_W'(i_wr_addr >> TILE_ADDR_W);
    end else begin : g_one_row
      assign rd_row = '0;
      assign wr_row = '0;
    end

    always_ff @(posedge i_clk) begin
      if (i_rd_en) rd_row_r <= rd_row;
    end

    for (genvar row = 0; row < TILE_ROWS; row++) begin : g_row
      logic tile_rd_en;
      logic tile_wr_en;

      assign tile_rd_en = i_rd_en && (rd_row == ROW_SEL_W'(row));
      assign tile_wr_en = i_wr_en && (wr_row == ROW_SEL_W'(row));

      for (genvar col = 0; col < TILE_COLS; col++) begin : g_col
        logic [TILE_WIDTH-1:0] tile_wr_data;
        logic [TILE_WIDTH-1:0] tile_rd_data;

        assign tile_wr_data = wr_data_pad[col*TILE_WIDTH+:TILE_WIDTH];
        assign rd_data_row[row][col*TILE_WIDTH+:TILE_WIDTH] = tile_rd_data;

        case (SHAPE)
          SHAPE_128X64: begin : g_128x64
            fakeregfile_128x64 u_macro (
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
          SHAPE_64X64: begin : g_64x64
            fakeregfile_64x64 u_macro (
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
          default:
          begin : g_32x46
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
        endcase
      end
    end

    // OUTPUT
    assign o_rd_data = rd_data_row[rd_row_r][WIDTH-1:0];

  end

  // ASSERTIONS
`ifndef SYNTHESIS
  initial begin
    assert (DEPTH >= 2)
    else $error("skr_ram_1r1w: DEPTH must be at least 2");
  end

  a_rd_addr_in_range :
  assert property (@(posedge i_clk) i_rd_en |-> (32'(i_rd_addr) < DEPTH))
  else $error("skr_ram_1r1w: read address out of range");

  a_wr_addr_in_range :
  assert property (@(posedge i_clk) i_wr_en |-> (32'(i_wr_addr) < DEPTH))
  else $error("skr_ram_1r1w: write address out of range");

  a_no_read_write_collision :
  assert property (@(posedge i_clk) i_rd_en && i_wr_en |-> i_rd_addr != i_wr_addr)
  else $error("skr_ram_1r1w: read and write of one address in one clock");
`endif

endmodule
