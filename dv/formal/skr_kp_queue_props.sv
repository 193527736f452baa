// Tile cap and occupancy bound of skr_kp_queue.
module skr_kp_queue_props
  import skr_pkg::*;
#(
    parameter int unsigned ROW_COUNT_W = 16,
    parameter int unsigned DEPTH       = 512,
    parameter int unsigned CAP         = TILE_CAP,
    parameter int unsigned COLS        = MAX_STRIPE_W / TILE_W  // tile columns of a stripe
) (
    input logic                       i_clk,
    input logic                       i_rst_n,
    input logic                       i_flush,
    input logic                       i_cap_en,
    input logic                       i_push_valid,
    input logic                       i_push_ready,
    input dim_t                       i_x,
    input dim_t                       i_y,
    input logic [    ROW_COUNT_W-1:0] i_first_row,
    input logic                       i_push,        // the keypoint enters the queue
    input logic                       i_drop,        // the keypoint is dropped by the cap
    input logic [$clog2(DEPTH+1)-1:0] i_count,
    input logic [    ROW_COUNT_W-1:0] i_head_row,    // counter row of the oldest queued keypoint
    input logic                       i_pick         // follow the tile of this keypoint
);

  localparam int unsigned BOUND = 3 * COLS * CAP;
  localparam int unsigned TILE_ROWS = 3;  // tile rows that queued keypoints may touch
  localparam int unsigned COL_W = $clog2(MAX_STRIPE_W / TILE_W);
  localparam int unsigned TILE_ROW_W = DIM_W - $clog2(TILE_H);
  localparam int unsigned KEPT_W = $clog2(CAP + 2);

  typedef logic [ROW_COUNT_W-1:0] row_count_t;

  logic take;
  logic [COL_W-1:0] col;
  logic [TILE_ROW_W-1:0] tile_row;

  assign take = i_push_valid && i_push_ready;
  assign col = COL_W'(i_x >> $clog2(TILE_W));
  assign tile_row = TILE_ROW_W'(i_y >> $clog2(TILE_H));

  // TILES SEEN
  // Keypoints of a stripe arrive row by row, so a tile is complete once a keypoint of a
  // later tile row or of another stripe arrives.
  logic                        row_valid_r;
  row_count_t                  first_row_r;
  logic       [TILE_ROW_W-1:0] tile_row_r;
  logic       [(1<<COL_W)-1:0] seen_r;
  logic                        same_row;
  logic                        new_tile;

  assign same_row = row_valid_r && (first_row_r == i_first_row) && (tile_row_r == tile_row);
  assign new_tile = !same_row || !seen_r[col];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      row_valid_r <= 1'b0;
      seen_r      <= '0;
    end else if (take) begin
      row_valid_r <= 1'b1;
      first_row_r <= i_first_row;
      tile_row_r  <= tile_row;
      seen_r      <= same_row ? seen_r : '0;
      seen_r[col] <= 1'b1;
    end
  end

  // FOLLOWED TILE
  // One tile, chosen at its first keypoint, is followed until it is complete, with the
  // count of its keypoints that went on.
  logic                        follow_r;
  row_count_t                  follow_first_r;
  logic       [TILE_ROW_W-1:0] follow_row_r;
  logic       [     COL_W-1:0] follow_col_r;
  logic       [    KEPT_W-1:0] kept_r;
  logic                        mine;
  logic                        start;

  assign mine = follow_r && take && (i_first_row == follow_first_r) && (tile_row == follow_row_r) &&
      (col == follow_col_r);
  assign start = take && new_tile && i_pick && (!follow_r || !same_row);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      follow_r <= 1'b0;
      kept_r   <= '0;
    end else if (start) begin
      follow_r       <= 1'b1;
      follow_first_r <= i_first_row;
      follow_row_r   <= tile_row;
      follow_col_r   <= col;
      kept_r         <= KEPT_W'(i_push);
    end else if (take && follow_r && !same_row) begin
      follow_r <= 1'b0;
    end else if (mine) begin
      kept_r <= kept_r + KEPT_W'(i_push);
    end
  end

  // CHECKS
  logic outcome_ok;
  logic cap_ok;
  logic kept_ok;
  logic bound_ok;
  logic room_ok;

  assign outcome_ok = !take || (i_push != i_drop);
  assign cap_ok = !mine || (i_drop == (i_cap_en && (32'(kept_r) >= CAP)));
  assign kept_ok = !follow_r || (32'(kept_r) <= CAP) || !i_cap_en;
  assign bound_ok = (32'(i_count) <= BOUND);
  assign room_ok = !i_push_valid || i_push_ready;

  // The window memory's retention rule keeps every keypoint that enters the queue
  // within the tile row of the oldest one queued or the two after it, which the bound
  // rests on. Counter rows of a stripe start on a tile row.
  row_count_t push_row;
  row_count_t tile_gap;
  logic       span_ok;

  assign push_row = i_first_row + row_count_t'(i_y);
  assign tile_gap = row_count_t'(push_row >> $clog2(
      TILE_H
  )) - row_count_t'(i_head_row >> $clog2(
      TILE_H
  ));
  assign span_ok = !(take && (i_count != '0)) || (32'(tile_gap[ROW_COUNT_W-$clog2(
      TILE_H
  )-1:0]) < TILE_ROWS);

`ifdef FORMAL
  always_ff @(posedge i_clk) begin
    if (i_rst_n && !i_flush) begin
      assert (outcome_ok);
      assert (cap_ok);
      assert (kept_ok);
      cover (mine && i_drop);
    end
  end
`ifndef FV_KP_BOUND
  always_ff @(posedge i_clk) begin
    if (i_rst_n && !i_flush) cover (mine && !i_cap_en && (32'(kept_r) == CAP));
  end
`endif
`ifdef FV_KP_BOUND
  always_ff @(posedge i_clk) begin
    if (i_rst_n && !i_flush) begin
      assert (bound_ok);
      assert (room_ok);
      cover (32'(i_count) == BOUND);
    end
  end
`endif
`else
  a_kp_outcome :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush) outcome_ok)
  else $error("skr_kp_queue_props: keypoint neither queued nor dropped, or both");

  a_kp_cap :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush) cap_ok)
  else $error("skr_kp_queue_props: tile cap applied to the wrong keypoint");

  a_kp_kept :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush) kept_ok)
  else $error("skr_kp_queue_props: more keypoints of a tile kept than the cap");

  a_kp_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush) bound_ok)
  else $error("skr_kp_queue_props: more keypoints queued than three tile rows can hold");

  a_kp_span :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush) span_ok)
  else $error("skr_kp_queue_props: keypoint queued three or more tile rows after the oldest");

  a_kp_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush) room_ok)
  else $error("skr_kp_queue_props: the refiner waited on a full keypoint queue");
`endif

endmodule
