// Keypoint queue: tile cap, then detection order until the window holds every reachable row.
module skr_kp_queue
  import skr_pkg::*;
#(
    parameter int unsigned ROW_COUNT_W = 16,  // stored-row counter of the window memory
    parameter int unsigned DEPTH = 512,
    parameter int unsigned REACH = 34,  // rows a keypoint reads on either side of its own
    parameter int unsigned CAP = TILE_CAP  // keypoints of a tile that go on
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_flush,
    input dim_t i_frame_h,
    input logic i_cap_en,  // low while the budget selector decides
    input logic i_push_valid,
    output logic o_push_ready,
    input keypoint_t i_push_kp,
    input logic [ROW_COUNT_W-1:0] i_push_first_row,
    output logic o_drop_tile_cap,  // pulse for a keypoint past the cap of its tile
    input logic [ROW_COUNT_W-1:0] i_newest_row,
    input logic i_ori_idle,
    output logic o_kp_valid,
    input logic i_kp_ready,
    output keypoint_t o_kp,
    output logic [ROW_COUNT_W-1:0] o_ori_first_row,  // stripe base inside the orientation unit
    output logic o_reserve_valid,
    output logic [ROW_COUNT_W-1:0] o_reserve,  // lowest row the head can read
    output logic o_idle
);

  typedef logic [ROW_COUNT_W-1:0] row_count_t;

  localparam int unsigned KP_W = $bits(keypoint_t);
  localparam int unsigned ENTRY_W = 2 * ROW_COUNT_W + KP_W;
  localparam int unsigned COUNT_W = $clog2(DEPTH + 1);
  localparam int unsigned TILE_COLS = MAX_STRIPE_W / TILE_W;
  localparam int unsigned TILE_COL_W = $clog2(TILE_COLS);
  localparam int unsigned TILE_ROW_W = DIM_W - $clog2(TILE_H);
  localparam int unsigned TILE_COUNT_W = $clog2(CAP + 1);
  // Queued keypoints lie within three tile rows of the oldest one, even at the top of a
  // stripe where a reserve is clamped to its first row and they span up to 49 rows.
  localparam int unsigned BOUND = 3 * TILE_COLS * CAP;

  // TILE CAP
  // A stripe holds at most eight tile columns, and its keypoints arrive row by row,
  // so one counter per column of the current tile row suffices.
  logic                                            take;
  logic       [  TILE_COL_W-1:0]                   tile_col;
  logic       [  TILE_ROW_W-1:0]                   tile_row;
  logic                                            same_row;
  logic       [TILE_COUNT_W-1:0]                   tile_count;
  logic                                            keep;
  logic                                            row_valid_r;
  row_count_t                                      row_base_r;
  logic       [  TILE_ROW_W-1:0]                   tile_row_r;
  logic       [   TILE_COLS-1:0][TILE_COUNT_W-1:0] tile_count_r;

  assign take = i_push_valid && o_push_ready;
  assign tile_col = TILE_COL_W'(i_push_kp.x_det >> $clog2(TILE_W));
  assign tile_row = TILE_ROW_W'(i_push_kp.y_det >> $clog2(TILE_H));
  assign same_row = row_valid_r && (row_base_r == i_push_first_row) && (tile_row_r == tile_row);
  assign tile_count = same_row ? tile_count_r[tile_col] : '0;
  assign keep = !i_cap_en || (tile_count < TILE_COUNT_W'(CAP));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      row_valid_r  <= 1'b0;
      row_base_r   <= '0;
      tile_row_r   <= '0;
      tile_count_r <= '0;
    end else if (take) begin
      row_valid_r <= 1'b1;
      row_base_r  <= i_push_first_row;
      tile_row_r  <= tile_row;
      if (!same_row) tile_count_r <= '0;
      tile_count_r[tile_col] <= tile_count + TILE_COUNT_W'(keep);
    end
  end

  // The drop pulse leaves from a flop, and a flush clears it with the keypoint it counts.
  logic drop;
  logic drop_r;

  assign drop = take && !keep;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) drop_r <= 1'b0;
    else drop_r <= drop;
  end

  assign o_drop_tile_cap = drop_r;

  // PUSH REGISTER
  // Each entry carries its reserve row, so the queue's reserve leaves through a mux only.
  // A kept keypoint waits here a clock, which keeps the reserve's adder off the FIFO's
  // bypass into its head, and the ready leaves one entry for it.
  logic                     push;
  logic                     push_r;
  keypoint_t                push_kp_r;
  row_count_t               push_first_row_r;
  row_count_t               push_reserve_r;
  logic                     empty;
  logic                     load;
  logic       [ENTRY_W-1:0] head;
  logic       [COUNT_W-1:0] count;
  keypoint_t                head_kp;
  row_count_t               head_first_row;
  row_count_t               head_reserve;

  assign push = take && keep;
  assign o_push_ready = (count < COUNT_W'(DEPTH - 1));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) push_r <= 1'b0;
    else push_r <= push;
  end

  always_ff @(posedge i_clk) begin
    if (push) begin
      push_kp_r        <= i_push_kp;
      push_first_row_r <= i_push_first_row;
      push_reserve_r   <= i_push_first_row + ((i_push_kp.y_det > dim_t'(REACH)) ?
          row_count_t'(i_push_kp.y_det) - row_count_t'(REACH) : '0);
    end
  end

  // QUEUE
  /* verilator lint_off PINCONNECTEMPTY */
  skr_fifo #(
      .DEPTH(DEPTH),
      .WIDTH(ENTRY_W)
  ) u_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_flush(i_flush),
      .i_push (push_r),
      .i_data ({push_reserve_r, push_first_row_r, push_kp_r}),
      .o_full (),
      .i_pop  (load),
      .o_data (head),
      .o_empty(empty),
      .o_count(count)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  assign {head_reserve, head_first_row, head_kp} = head;

  // RELEASE
  // The head moves into an output register once the window holds every row it reads. The
  // orientation unit reads through one stripe base, so a keypoint of another stripe moves
  // only while the unit is empty and the register holds nothing.
  row_count_t ready_row;
  row_count_t need_row;
  row_count_t ready_gap;
  logic       rows_ready;
  logic       same_base;
  logic       out_valid_r;
  keypoint_t  out_kp_r;
  row_count_t out_first_row_r;
  row_count_t out_reserve_r;
  logic       pop;
  row_count_t ori_first_row_r;

  always_comb begin
    need_row = row_count_t'(head_kp.y_det) + row_count_t'(REACH);
    if (need_row > row_count_t'(i_frame_h) - 1'b1) need_row = row_count_t'(i_frame_h) - 1'b1;
    ready_row = head_first_row + need_row;
  end

  assign ready_gap = i_newest_row - ready_row;
  assign rows_ready = !ready_gap[ROW_COUNT_W-1];
  assign pop = out_valid_r && i_kp_ready;
  assign same_base = out_valid_r ? (pop && (out_first_row_r == head_first_row)) :
      (i_ori_idle || (ori_first_row_r == head_first_row));
  assign load = !empty && rows_ready && same_base;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) out_valid_r <= 1'b0;
    else if (load || pop) out_valid_r <= load;
  end

  always_ff @(posedge i_clk) begin
    if (load) begin
      out_kp_r        <= head_kp;
      out_first_row_r <= head_first_row;
      out_reserve_r   <= head_reserve;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) ori_first_row_r <= '0;
    else if (pop) ori_first_row_r <= out_first_row_r;
  end

  assign o_kp_valid = out_valid_r;
  assign o_kp = out_kp_r;
  assign o_ori_first_row = ori_first_row_r;

  // RESERVE
  assign o_reserve_valid = out_valid_r || !empty || push_r;
  assign o_reserve = out_valid_r ? out_reserve_r : !empty ? head_reserve : push_reserve_r;
  assign o_idle = !out_valid_r && (count == '0) && !push_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  logic       [COUNT_W-1:0] held;
  row_count_t               oldest_row;
  row_count_t               reserve_gap;

  assign held = count + COUNT_W'(out_valid_r) + COUNT_W'(push_r);
  assign oldest_row = out_valid_r ? out_first_row_r + row_count_t'(out_kp_r.y_det) :
      !empty ? head_first_row + row_count_t'(head_kp.y_det) :
      push_first_row_r + row_count_t'(push_kp_r.y_det);
  assign reserve_gap = oldest_row - o_reserve;

  a_reserve_reach :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
      o_reserve_valid |-> reserve_gap <= row_count_t'(REACH))
  else $error("skr_kp_queue: reserve row not within the reach of the oldest keypoint");

  a_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush) held <= COUNT_W'(BOUND))
  else $error("skr_kp_queue: more keypoints queued than three tile rows can hold");

  a_release_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
      o_kp_valid && !i_kp_ready && i_rst_n && !i_flush |=> o_kp_valid && $stable(
      o_kp
  ))
  else $error("skr_kp_queue: keypoint withdrawn before it was taken");

  a_tile_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
      take && row_valid_r && row_base_r == i_push_first_row |-> tile_row >= tile_row_r)
  else $error("skr_kp_queue: keypoints of a stripe out of row order");

  a_push_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush) i_push_valid |-> o_push_ready)
  else $error("skr_kp_queue: the refiner waited on a full queue");
`endif

endmodule
