// Pixel pairs of the stripe fetcher, taken from the fetch buffer two per clock.
module skr_fetch_unpack
  import skr_pkg::*;
  import skr_fetch_pkg::*;
(
    input  logic                         i_clk,
    input  logic                         i_rst_n,
    input  logic                         i_freeze,
    input  logic                         i_stop,
    input  logic                         i_flush,
    input  beat_seq_t                    i_wr_seq,
    input  logic                         i_plan_valid,
    input  fetch_plan_t                  i_plan,
    output logic                         o_plan_pop,
    output beat_seq_t                    o_free_seq,
    output logic                         o_rd_en,
    output logic        [BUF_ADDR_W-1:0] o_rd_addr,
    input  logic        [AXI_DATA_W-1:0] i_rd_data,
    output logic                         o_pix_valid,
    output pix_pair_t                    o_pix,
    output logic                         o_busy
);

  localparam row_t FIRST_ROW = row_t'(-signed'(FILTER_REACH));

  // PAIR STAGE
  fetch_plan_t       plan_r;
  logic              pair_valid_r;
  row_t              row_r;
  col_t              col_r;
  row_byte_t         offset_r;  // byte of lane 0 of the last pair inside the frame
  pair_src_e         src_r;
  logic              sos_r;
  logic              eos_r;
  logic              sol_r;
  logic              eol_r;
  beat_seq_t         row_base_r;  // first beat of the row
  beat_seq_t         seq_r;  // beat that holds the pair
  logic        [3:0] lane0_r;
  logic        [3:0] lane1_r;
  logic        [1:0] pixel_bytes_r;

  logic              advance;
  logic              take;
  logic              ready;
  beat_seq_t         written;

  fetch_plan_t       plan_nxt;
  logic              pair_valid_nxt;
  logic              next_in_row;
  logic              row_start;
  row_t              row_nxt;
  col_t              col_nxt;
  row_byte_t         offset_nxt;
  pair_src_e         src_nxt;
  logic              eol_nxt;
  beat_seq_t         row_base_nxt;
  beat_seq_t         row_base_after;  // first beat of the next row
  beat_seq_t         seq_nxt;
  logic              beat_crossed;
  logic        [3:0] pixel_bytes;
  logic        [3:0] lane0_nxt;
  logic        [3:0] lane1_nxt;

  // A beat is readable once its write is a clock old.
  assign written = i_wr_seq - seq_r - beat_seq_t'(1);
  assign ready = (written < beat_seq_t'(BUF_BEATS));
  assign take = pair_valid_r && ready && !i_freeze && !i_stop;
  assign advance = !i_freeze && !i_stop && (!pair_valid_r || take);

  // Choices are made on registers and every sum is formed beside them, to keep the
  // path through the pair stage short.
  assign next_in_row = pair_valid_r && !eol_r;
  assign row_start = !next_in_row;
  assign row_base_after = row_base_r + beat_seq_t'(plan_r.row_beats);
  assign beat_crossed = ({1'b0, offset_r[3:0]} + {2'b0, pixel_bytes_r, 1'b0}) >= 5'd16;

  always_comb begin
    plan_nxt       = plan_r;
    pair_valid_nxt = pair_valid_r;
    row_nxt        = row_r;
    row_base_nxt   = row_base_r;
    o_plan_pop     = 1'b0;

    if (next_in_row) begin
      // next pair of the row
    end else if (pair_valid_r && !eos_r) begin
      row_nxt      = row_r + row_t'(1);
      row_base_nxt = row_base_after;
    end else begin
      if (pair_valid_r) row_base_nxt = row_base_after;
      pair_valid_nxt = i_plan_valid;
      o_plan_pop     = advance && i_plan_valid;
      plan_nxt       = i_plan;
      row_nxt        = FIRST_ROW;
    end

    if (next_in_row) begin
      col_nxt = col_r + col_t'(NUM_LANES);
      eol_nxt = (col_r == plan_r.col_before_last);
      if (col_r < -col_t'(NUM_LANES)) src_nxt = SRC_LEFT;
      else if (col_r >= plan_r.col_edge) src_nxt = SRC_RIGHT;
      else src_nxt = SRC_INSIDE;
      if (src_r == SRC_INSIDE && src_nxt == SRC_INSIDE) begin
        offset_nxt = offset_r + row_byte_t'({pixel_bytes_r, 1'b0});
        seq_nxt    = seq_r + beat_seq_t'(beat_crossed);
      end else begin
        offset_nxt = offset_r;
        seq_nxt    = seq_r;
      end
    end else begin
      col_nxt    = plan_nxt.col_first;
      eol_nxt    = 1'b0;
      src_nxt    = plan_nxt.col_first[COL_W-1] ? SRC_LEFT : SRC_INSIDE;
      offset_nxt = row_byte_t'(plan_nxt.byte_first);
      seq_nxt    = row_base_nxt;
    end

    // Both lanes of a pair past the right edge repeat the pixel after the last inside pair.
    pixel_bytes = (plan_nxt.fmt == FMT_8BIT) ? 4'd1 : 4'd2;
    lane0_nxt   = offset_nxt[3:0];
    if (src_nxt == SRC_RIGHT) lane0_nxt = offset_nxt[3:0] + pixel_bytes;
    lane1_nxt = (src_nxt == SRC_INSIDE) ? lane0_nxt + pixel_bytes : lane0_nxt;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pair_valid_r <= 1'b0;
      row_base_r   <= '0;
    end else if (i_flush) begin
      pair_valid_r <= 1'b0;
      row_base_r   <= i_wr_seq;
    end else if (advance) begin
      pair_valid_r <= pair_valid_nxt;
      row_base_r   <= row_base_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    if (advance) begin
      plan_r        <= plan_nxt;
      row_r         <= row_nxt;
      col_r         <= col_nxt;
      offset_r      <= offset_nxt;
      src_r         <= src_nxt;
      sol_r         <= row_start;
      eol_r         <= eol_nxt;
      sos_r         <= row_start && (row_nxt == FIRST_ROW);
      eos_r         <= eol_nxt && (row_r == plan_r.row_last);
      seq_r         <= seq_nxt;
      pixel_bytes_r <= pixel_bytes[1:0];
      lane0_r       <= lane0_nxt;
      lane1_r       <= lane1_nxt;
    end
  end

  assign o_free_seq = pair_valid_r ? seq_r : row_base_r;
  assign o_rd_en    = take;
  assign o_rd_addr  = seq_r[BUF_ADDR_W-1:0];

  // READ STAGE
  logic            read_valid_r;
  pix_pair_t       read_pair_r;  // pair fields, pixels excepted
  fmt_e            read_fmt_r;
  logic      [3:0] read_lane0_r;
  logic      [3:0] read_lane1_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) read_valid_r <= 1'b0;
    else if (i_flush) read_valid_r <= 1'b0;
    else if (!i_freeze) read_valid_r <= take;
  end

  always_ff @(posedge i_clk) begin
    if (take) begin
      read_pair_r.sos <= sos_r;
      read_pair_r.eos <= eos_r;
      read_pair_r.sol <= sol_r;
      read_pair_r.eol <= eol_r;
      read_pair_r.x0  <= plan_r.x0;
      read_pair_r.xe  <= plan_r.xe;
      read_pair_r.row <= row_r;
      read_pair_r.col <= col_r;
      read_pair_r.pix <= '0;
      read_fmt_r      <= plan_r.fmt;
      read_lane0_r    <= lane0_r;
      read_lane1_r    <= lane1_r;
    end
  end

  // FORMAT
  function automatic pix_t convert(input logic [AXI_DATA_W-1:0] beat, input logic [3:0] lane,
                                   input fmt_e fmt);
    logic [7:0] low;
    logic [7:0] high;
    low  = beat[8*lane+:8];
    high = beat[8*{lane[3:1], 1'b1}+:8];
    case (fmt)
      FMT_8BIT:  return {low, 8'h00};
      FMT_10BIT: return {high[1:0], low, 6'h00};
      default:   return {high, low};
    endcase
  endfunction

  // OUTPUT STAGE
  logic      pix_valid_r;
  pix_pair_t pix_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) pix_valid_r <= 1'b0;
    else if (i_flush) pix_valid_r <= 1'b0;
    else if (!i_freeze) pix_valid_r <= read_valid_r;
  end

  always_ff @(posedge i_clk) begin
    if (!i_freeze && read_valid_r) begin
      pix_r        <= read_pair_r;
      pix_r.pix[0] <= convert(i_rd_data, read_lane0_r, read_fmt_r);
      pix_r.pix[1] <= convert(i_rd_data, read_lane1_r, read_fmt_r);
    end
  end

  assign o_pix_valid = pix_valid_r;
  assign o_pix       = pix_r;
  assign o_busy      = pair_valid_r || read_valid_r || pix_valid_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  logic [$bits(pix_pair_t):0] held;

  assign held = {pix_valid_r, pix_valid_r ? pix_r : '0};

  a_hold_in_freeze :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
      i_freeze && i_rst_n |=> $stable(
      held
  ))
  else $error("skr_fetch_unpack: output changed in a freeze");

  a_pair_even :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) pair_valid_r |-> !col_r[0])
  else $error("skr_fetch_unpack: odd lane 0 column");

  a_lanes_in_beat :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      pair_valid_r |-> (lane0_r <= lane1_r) && (plan_r.fmt == FMT_8BIT || !lane1_r[0]))
  else $error("skr_fetch_unpack: pair straddles a beat");

  a_read_behind_write :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      take |-> (i_wr_seq - seq_r) <= beat_seq_t'(BUF_BEATS))
  else $error("skr_fetch_unpack: read of a beat not yet written");
`endif

endmodule
