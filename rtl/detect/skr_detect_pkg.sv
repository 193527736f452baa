// Types and sizes of the DoG detector.
package skr_detect_pkg;

  import skr_pkg::*;

  // WINDOW GEOMETRY
  localparam int unsigned DOG_ROWS = 5;  // rows y - 2 to y + 2
  localparam int unsigned STORED_ROWS = DOG_ROWS - 1;
  localparam int unsigned CENTRE_ROW = 2;
  localparam int unsigned MID_LEVELS = 3;  // levels 1 to 3 hold candidates
  localparam int unsigned NUM_CANDS = NUM_LANES * MID_LEVELS;
  localparam int unsigned NEIGHBOUR_COLS = 3;
  localparam int unsigned TEST_COLS = NUM_LANES + 2;  // columns m - 1 to m + 2
  localparam int unsigned BOX_COLS = NUM_LANES + BOX - 1;  // columns m - 2 to m + 3

  // LINE BUFFER
  localparam int unsigned LINE_PAIRS = MAX_STRIPE_W / NUM_LANES;  // columns x0 to xe - 1
  localparam int unsigned LINE_ADDR_W = $clog2(LINE_PAIRS);
  localparam int unsigned EDGE_PAIRS = 2;  // columns x0 - 2, x0 - 1 and xe, xe + 1

  // POSITIONS
  localparam int unsigned POS_W = COL_W + 1;
  typedef logic signed [POS_W-1:0] pos_t;

  // SAMPLE GROUPS
  typedef dog_t [DOG_ROWS-1:0] dog_column_t;  // row 0 is the oldest
  typedef dog_column_t [NUM_DOG-1:0] dog_stack_t;  // every level of one column
  typedef dog_stack_t [NUM_LANES-1:0] dog_pair_t;
  typedef dog_t [NUM_LANES-1:0][NUM_DOG-1:0] dog_row_pair_t;
  typedef dog_t [NUM_LANES-1:0][NUM_DOG-1:0][STORED_ROWS-1:0] dog_line_t;  // line buffer word

  // Bit lane * MID_LEVELS + level - 1, which is also the order of capture.
  typedef logic [NUM_CANDS-1:0] cand_mask_t;
  typedef logic [NEIGHBOUR_COLS-1:0] col_mask_t;

endpackage
