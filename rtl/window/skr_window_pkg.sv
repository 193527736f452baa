// Sizes and types of the window memory.
package skr_window_pkg;

  import skr_pkg::*;

  // STORED ROWS
  localparam int unsigned WIN_ROWS = 80;
  localparam int unsigned NUM_SLOTS = WIN_ROWS / 2;  // one slot per row pair
  localparam int unsigned SLOT_W = $clog2(NUM_SLOTS);
  localparam int unsigned ROW_COUNT_W = STORED_ROW_W;
  localparam int unsigned PAIR_COUNT_W = ROW_COUNT_W - 1;
  localparam int unsigned STRIPE_ROW_STEP = 32;  // each stripe's first row counter
  localparam int unsigned STRIPE_PAIR_STEP = STRIPE_ROW_STEP / 2;

  typedef stored_row_t row_count_t;
  typedef logic [PAIR_COUNT_W-1:0] pair_count_t;
  typedef logic [SLOT_W-1:0] slot_t;

  // QUADS AND BANKS
  localparam int unsigned NUM_LEVELS = 3;  // G1, G2 and G3
  localparam int unsigned LEVEL_W = 2;
  localparam int unsigned QUAD_PIX = 4;  // index {odd row, odd column}
  localparam int unsigned QUAD_COLS = MAX_GAUSS_PIXELS / 2;  // 296
  localparam int unsigned QUAD_COL_W = $clog2(QUAD_COLS);
  localparam int unsigned NUM_WIN_BANKS = 16;
  localparam int unsigned BANK_W = $clog2(NUM_WIN_BANKS);
  localparam int unsigned SLOT_WORDS = (QUAD_COLS + NUM_WIN_BANKS - 1) / NUM_WIN_BANKS;  // 19
  localparam int unsigned BANK_DEPTH = NUM_SLOTS * SLOT_WORDS;  // 760
  localparam int unsigned BANK_ADDR_W = $clog2(BANK_DEPTH);

  typedef logic [QUAD_COL_W-1:0] quad_col_t;
  typedef logic [BANK_W-1:0] bank_t;
  typedef logic [BANK_ADDR_W-1:0] bank_addr_t;
  typedef pix_t [QUAD_PIX-1:0] quad_t;
  typedef quad_t [NUM_LEVELS-1:0] bank_word_t;  // all three levels of one quad
  typedef pix_t [NUM_LEVELS-1:0][NUM_LANES-1:0] level_pair_t;  // staging entry

  // WRITE QUEUES
  localparam int unsigned QUEUE_DEPTH = 3;
  localparam int unsigned QUEUE_URGENT = QUEUE_DEPTH - 1;  // this many wins over the read

  typedef struct packed {
    logic       pair_odd;  // pair count bit 0, to tell a finished pair's quads
    bank_addr_t addr;
    bank_word_t data;
  } quad_write_t;

  // READ PIPELINE
  localparam int unsigned READ_PIX = 4 * WIN_POINTS;  // index 4 point + {y1, x1}
  localparam int unsigned FRAC_W = 8;
  localparam int unsigned INT_W = LATTICE_W - 16;  // integer part of a Q.16 position
  localparam int unsigned WEIGHT_ONE = 256;
  localparam int unsigned WEIGHT_W = FRAC_W + 1;
  localparam int unsigned HORZ_W = 24;  // t and b
  localparam int unsigned VERT_W = 32;  // (256 - f_y) t and f_y b
  localparam int unsigned SAMPLE_ROUND = 1 << 13;
  localparam int unsigned SAMPLE_SHIFT = 14;

  typedef logic [FRAC_W-1:0] frac_t;
  typedef logic signed [INT_W-1:0] pos_int_t;

endpackage
