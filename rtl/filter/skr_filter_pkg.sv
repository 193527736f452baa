// Sizes, types and adder helpers of the scale-space filter bank.
package skr_filter_pkg;

  import skr_pkg::*;

  // LINE BUFFER
  localparam int unsigned LINE_ROWS = 2 * FILTER_REACH;  // rows kept besides the arriving one
  localparam int unsigned LINE_DEPTH = MAX_ROW_PIXELS / NUM_LANES;
  localparam int unsigned PAIR_W = $clog2(LINE_DEPTH);
  localparam int unsigned PAIR_BITS = NUM_LANES * PIX_W;
  localparam int unsigned LINE_WIDTH = LINE_ROWS * PAIR_BITS;
  localparam int unsigned COLUMN_ROWS = LINE_ROWS + 1;

  // ARITHMETIC
  localparam int unsigned TAP_W = PIX_W + 1;  // sum of a symmetric pair
  localparam int unsigned ACC_W = 32;
  localparam int unsigned ROUND_SHIFT = 16;
  localparam int unsigned DOT_STAGES = 3;  // multiply, carry-save sum, rounding
  localparam logic [ACC_W-1:0] ROUND_HALF = ACC_W'(1) << (ROUND_SHIFT - 1);

  // HORIZONTAL WINDOW
  localparam int unsigned LAG_PAIRS = (FILTER_REACH + 1) / NUM_LANES;  // 8
  localparam int unsigned WIN_PAIRS = 2 * LAG_PAIRS;  // stored pairs behind the newest
  localparam int unsigned WIN_COLS = (WIN_PAIRS + 1) * NUM_LANES;
  localparam int unsigned FIRST_OUT_PAIR = (HALO - GAUSS_MARGIN) / NUM_LANES + LAG_PAIRS;  // 16

  typedef logic [PAIR_W-1:0] pair_idx_t;
  typedef logic [TAP_W-1:0] tap_t;
  typedef tap_t [TAPS_HALF-1:0] tap_set_t;  // [0] is the centre sample
  typedef logic [ACC_W-1:0] acc_t;
  typedef pix_t [NUM_SCALES-1:0][NUM_LANES-1:0] scale_pair_t;

  // STREAM POSITION
  typedef struct packed {
    logic sos;
    logic eos;
    logic sol;
    logic eol;
    dim_t x0;
    dim_t xe;
    row_t row;
    col_t col;
    pair_idx_t pair;  // pair index within the row, also the line buffer address
  } filter_tag_t;

  // OUTPUT POSITION
  typedef struct packed {
    logic sos;
    logic eos;
    logic sol;
    logic eol;
    dim_t x0;
    dim_t xe;
    row_t row;
    col_t col;
  } gauss_tag_t;

  // CARRY-SAVE HELPERS
  typedef struct packed {
    acc_t sum;
    acc_t carry;
  } acc_cs_t;

  function automatic acc_cs_t add_3to2(input acc_t a, input acc_t b, input acc_t c);
    acc_cs_t result;
    result.sum   = a ^ b ^ c;
    result.carry = ((a & b) | (a & c) | (b & c)) << 1;
    return result;
  endfunction

  function automatic acc_cs_t add_4to2(input acc_t a, input acc_t b, input acc_t c, input acc_t d);
    acc_cs_t first;
    first = add_3to2(a, b, c);
    return add_3to2(first.sum, first.carry, d);
  endfunction

  // Product in carry-save form, from sixteen partial products in three 4:2 levels
  function automatic acc_cs_t multiply_cs(input tap_t multiplicand, input pix_t multiplier);
    acc_t    [PIX_W-1:0] partial;
    acc_cs_t [      3:0] first;
    acc_cs_t [      1:0] second;
    for (int bit_index = 0; bit_index < PIX_W; bit_index++) begin
      partial[bit_index] = multiplier[bit_index] ? (ACC_W'(multiplicand) << bit_index) : '0;
    end
    for (int group = 0; group < 4; group++) begin
      first[group] =
          add_4to2(partial[4*group], partial[4*group+1], partial[4*group+2], partial[4*group+3]);
    end
    for (int group = 0; group < 2; group++) begin
      second[group] = add_4to2(first[2*group].sum, first[2*group].carry, first[2*group+1].sum,
                               first[2*group+1].carry);
    end
    return add_4to2(second[0].sum, second[0].carry, second[1].sum, second[1].carry);
  endfunction

  // Sixteen carry-save products to one carry-save sum in four 4:2 levels
  function automatic acc_cs_t add_products(input acc_cs_t [TAPS_HALF-1:0] product);
    acc_cs_t [TAPS_HALF-1:0] level;
    level = product;
    for (int width = TAPS_HALF / 2; width >= 1; width /= 2) begin
      for (int index = 0; index < width; index++) begin
        level[index] = add_4to2(level[2*index].sum, level[2*index].carry, level[2*index+1].sum,
                                level[2*index+1].carry);
      end
    end
    return level[0];
  endfunction

endpackage
