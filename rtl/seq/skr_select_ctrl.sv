// Budget selector control: stripe inside, completed rows, stripe end and retained rows.
module skr_select_ctrl
  import skr_pkg::*;
#(
    parameter int unsigned ROW_COUNT_W = 16,  // stored-row counter of the window memory
    parameter int unsigned REACH = 34,
    parameter int unsigned DETECT_LAG = 8,  // stored rows past the newest candidate's row
    localparam int unsigned TILE_ROW_W = DIM_W - $clog2(TILE_H)
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_flush,
    input dim_t i_frame_h,
    input logic [ROW_COUNT_W-1:0] i_newest_row,
    // ACCEPTED KEYPOINT WAITING FOR THE SELECTOR
    input logic i_acc_valid,
    input logic [ROW_COUNT_W-1:0] i_acc_first_row,
    input dim_t i_acc_y,
    output logic o_acc_allow,
    input logic i_acc_take,
    // OLDEST UNRESOLVED CANDIDATE
    input logic i_oldest_valid,
    input logic [ROW_COUNT_W-1:0] i_oldest_first_row,
    input logic i_oldest_y_valid,
    input dim_t i_oldest_y,
    // SELECTOR
    input logic i_select_idle,
    input logic [TILE_ROW_W-1:0] i_oldest_row,  // tile row of the selector's oldest keypoint
    output row_t o_rows_done,
    output logic o_stripe_end,
    output logic [ROW_COUNT_W-1:0] o_first_row,  // stripe base of every keypoint inside
    output logic o_reserve_valid,
    output logic [ROW_COUNT_W-1:0] o_reserve
);

  typedef logic [ROW_COUNT_W-1:0] row_count_t;
  typedef logic signed [ROW_COUNT_W-1:0] row_gap_t;

  // STRIPE INSIDE
  // A keypoint of the next stripe waits until its own stripe has been ended
  // and the selector has handed out the last keypoint of it.
  row_count_t first_row_r;
  logic       open_r;

  assign o_acc_allow = open_r ? (i_acc_first_row == first_row_r) : i_select_idle;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      first_row_r <= '0;
      open_r      <= 1'b0;
    end else begin
      if (i_acc_take) first_row_r <= i_acc_first_row;
      if (i_acc_take) open_r <= 1'b1;
      else if (o_stripe_end) open_r <= 1'b0;
    end
  end

  assign o_first_row = first_row_r;

  // COMPLETED ROWS
  // Every candidate of a row is detected once the window holds DETECT_LAG rows
  // more, and the whole stripe once it holds the last row. A detected candidate
  // that is not yet at the queue head lies above that bound. The stored row and
  // the frame height are taken a clock late, so the completed rows depend on
  // registers only, and an accepted keypoint that waits is older than every
  // candidate.
  row_count_t newest_r;
  dim_t       frame_h_r;
  row_gap_t   stored;
  row_gap_t   last_row;
  logic       stored_all;
  logic       oldest_here;
  logic       waiting_here;
  row_gap_t   detected;
  row_gap_t   resolved;
  row_gap_t   done;

  always_ff @(posedge i_clk) begin
    newest_r  <= i_newest_row;
    frame_h_r <= i_frame_h;
  end

  assign stored = row_gap_t'(newest_r - first_row_r);
  assign last_row = row_gap_t'(frame_h_r) - row_gap_t'(1);
  assign stored_all = (stored >= last_row);
  assign oldest_here = i_oldest_valid && (i_oldest_first_row == first_row_r);
  assign waiting_here = i_acc_valid && (i_acc_first_row == first_row_r);

  always_comb begin
    detected = stored_all ? last_row : stored - row_gap_t'(DETECT_LAG);
    if (detected < row_gap_t'(-1)) detected = row_gap_t'(-1);
    resolved = last_row;
    if (oldest_here && i_oldest_y_valid) resolved = row_gap_t'(i_oldest_y) - row_gap_t'(1);
    if (waiting_here) resolved = row_gap_t'(i_acc_y) - row_gap_t'(1);
    done = (resolved < detected) ? resolved : detected;
  end

  // The rows of an octave fit row_t, so the high bits only carry the sign.
  logic unused_done_high;

  assign unused_done_high = ^done[ROW_COUNT_W-1:ROW_W];
  assign o_rows_done = done[ROW_W-1:0];

  // The stripe end is given once a stripe, when every row is stored and no candidate or
  // waiting keypoint of the stripe is left, and before any keypoint of the next stripe is
  // taken.
  assign o_stripe_end = open_r && stored_all && !oldest_here && !waiting_here;

  // RESERVE
  dim_t low_first;

  assign o_reserve_valid = !i_select_idle;
  assign low_first = {i_oldest_row, ($clog2(TILE_H))'(0)};
  assign o_reserve = first_row_r + ((low_first > dim_t'(REACH)) ?
      row_count_t'(low_first) - row_count_t'(REACH) : '0);

  // ASSERTIONS
`ifndef SYNTHESIS
  a_take_allowed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
      i_acc_take |-> i_acc_valid && o_acc_allow)
  else $error("skr_select_ctrl: keypoint of another stripe taken");

  a_row_not_done :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
      i_acc_take && !i_select_idle |-> $signed(
      {1'b0, i_acc_y}
  ) > $signed(
      o_rows_done
  ))
  else $error("skr_select_ctrl: keypoint taken for a row already complete");

  a_oldest_not_ahead :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
      i_acc_take && !i_select_idle |-> i_oldest_row <= TILE_ROW_W'(i_acc_y >> $clog2(
      TILE_H
  )))
  else $error("skr_select_ctrl: oldest row of the selector past a keypoint it takes");

  a_no_stripe_end_on_take :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush) !(o_stripe_end && i_acc_take))
  else $error("skr_select_ctrl: stripe end with a keypoint of the same stripe");
`endif

endmodule
