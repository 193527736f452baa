// Sizes and types of the keypoint selector.
package skr_select_pkg;

  import skr_pkg::*;

  // TILES IN FLIGHT
  localparam int unsigned ROW_SLOTS = 3;  // tile rows held at once
  localparam int unsigned ROW_SLOT_W = 2;
  localparam int unsigned STRIPE_TILES = MAX_STRIPE_W / TILE_W;  // 8
  localparam int unsigned TILE_IDX_W = $clog2(STRIPE_TILES);
  localparam int unsigned TILE_X_W = $clog2(TILE_W);
  localparam int unsigned TILE_Y_W = $clog2(TILE_H);
  localparam int unsigned TILE_COL_W = DIM_W - TILE_X_W;
  localparam int unsigned TILE_ROW_W = DIM_W - TILE_Y_W;

  // PER-TILE LISTS
  localparam int unsigned BUDGET_W = 4;
  localparam int unsigned MAX_ENTRIES = (1 << BUDGET_W) - 1;  // 15, the largest budget
  localparam int unsigned ENTRY_W = BUDGET_W;
  localparam int unsigned COUNT_W = $clog2(TILE_CAP + 1);
  localparam int unsigned STRENGTH_W = 24;  // abs(response), -2^23 included
  localparam int unsigned STORE_DEPTH = ROW_SLOTS * STRIPE_TILES * (1 << ENTRY_W);  // 384
  localparam int unsigned STORE_ADDR_W = ROW_SLOT_W + TILE_IDX_W + ENTRY_W;

  typedef logic [ROW_SLOT_W-1:0] row_slot_t;
  typedef logic [TILE_IDX_W-1:0] tile_idx_t;
  typedef logic [TILE_COL_W-1:0] tile_col_t;
  typedef logic [TILE_ROW_W-1:0] tile_row_t;
  typedef logic [TILE_Y_W-1:0] tile_y_t;
  typedef logic [BUDGET_W-1:0] budget_t;
  typedef logic [ENTRY_W-1:0] entry_t;
  typedef logic [COUNT_W-1:0] count_t;
  typedef logic [STRENGTH_W-1:0] strength_t;
  typedef logic [STORE_ADDR_W-1:0] store_addr_t;

  // A list holds the kept entries of one tile in detection order.
  typedef struct packed {
    entry_t entry;  // store word within the tile
    tile_y_t y;  // detected row within the tile row
  } order_t;

  // KEYPOINT IN THE PIPELINE
  typedef struct packed {
    keypoint_t kp;
    strength_t strength;
    row_slot_t row_slot;
    tile_idx_t tile;
    tile_col_t col;
    tile_y_t   y;
  } stage_t;

endpackage
