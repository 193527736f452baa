// Selector unit: refiner results to kept keypoints, with the candidate rows and the selector control.
module skr_select
  import skr_pkg::*;
  import skr_select_pkg::*;
  import skr_refine_pkg::refine_res_t;
  import skr_refine_pkg::REFINE_ACCEPTED;
#(
    parameter bit          BUDGET_EN    = 1'b1,
    parameter int unsigned ROW_COUNT_W  = 16,  // stored-row counter of the window memory
    parameter int unsigned CAND_DEPTH   = 64,  // candidate queue
    parameter int unsigned REFINE_DEPTH = 64,  // candidates inside the refiner
    parameter int unsigned REACH        = 34   // rows a keypoint reads on either side of its own
) (
    input  logic                   i_clk,
    input  logic                   i_rst_n,
    input  logic                   i_flush,
    // SETTINGS OF THE PASS
    input  dim_t                   i_frame_h,
    input  budget_t                i_budget,
    // WINDOW MEMORY
    input  logic [ROW_COUNT_W-1:0] i_first_row,
    input  logic [ROW_COUNT_W-1:0] i_newest_row,
    // CANDIDATE QUEUE HEAD
    input  logic                   i_cand_pulse,
    input  logic                   i_cand_valid,
    input  logic                   i_cand_ready,      // of the refiner
    input  dim_t                   i_cand_y,
    // REFINER RESULTS
    input  logic                   i_res_valid,
    output logic                   o_res_ready,
    input  refine_res_t            i_res,
    // KEPT KEYPOINTS
    output logic                   o_kept_valid,
    input  logic                   i_kept_ready,
    output keypoint_t              o_kept,
    output logic [ROW_COUNT_W-1:0] o_kept_first_row,
    // EVENTS
    output logic                   o_drop_tile_cap,
    output logic                   o_drop_budget,
    // RETENTION
    output logic                   o_reserve_valid,
    output logic [ROW_COUNT_W-1:0] o_reserve,         // lowest row a keypoint or candidate inside can read
    output logic                   o_idle
);

  typedef logic [ROW_COUNT_W-1:0] row_count_t;

  localparam int unsigned WAIT_DEPTH = 2;

  function automatic row_count_t reserve_of(input row_count_t first_row, input dim_t y);
    return first_row + ((y > dim_t'(REACH)) ? row_count_t'(y) - row_count_t'(REACH) : '0);
  endfunction

  // CANDIDATE ROWS
  logic       res_take;
  row_count_t res_first_row;
  logic       cand_reserve_valid;
  row_count_t cand_reserve;
  logic       oldest_cand_valid;
  row_count_t oldest_cand_first_row;
  logic       oldest_cand_y_valid;
  dim_t       oldest_cand_y;
  logic       cand_rows_idle;

  assign res_take = i_res_valid && o_res_ready;

  skr_cand_rows #(
      .ROW_COUNT_W (ROW_COUNT_W),
      .QUEUE_DEPTH (CAND_DEPTH),
      .REFINE_DEPTH(REFINE_DEPTH),
      .REACH       (REACH)
  ) u_cand_rows (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_flush           (i_flush),
      .i_first_row       (i_first_row),
      .i_cand_pulse      (i_cand_pulse),
      .i_cand_valid      (i_cand_valid),
      .i_cand_take       (i_cand_valid && i_cand_ready),
      .i_cand_y          (i_cand_y),
      .i_res_take        (res_take),
      .o_res_first_row   (res_first_row),
      .o_reserve_valid   (cand_reserve_valid),
      .o_reserve         (cand_reserve),
      .o_oldest_valid    (oldest_cand_valid),
      .o_oldest_first_row(oldest_cand_first_row),
      .o_oldest_y_valid  (oldest_cand_y_valid),
      .o_oldest_y        (oldest_cand_y),
      .o_idle            (cand_rows_idle)
  );

  // WAITING KEYPOINTS
  // Every result is taken while this queue has room, so the refiner's ready comes from
  // its count. Accepted keypoints wait here with their stripe base until the core may
  // take them, and other outcomes end here.
  logic                                 wait_full;
  logic                                 wait_empty;
  logic                                 wait_push;
  logic                                 wait_pop;
  keypoint_t                            wait_kp;
  row_count_t                           wait_first_row;
  logic       [$clog2(WAIT_DEPTH+1)-1:0] wait_count;
  logic                                 unused_level_det;

  assign o_res_ready = !wait_full;
  assign wait_push = res_take && (i_res.outcome == REFINE_ACCEPTED);
  assign unused_level_det = ^{i_res.level_det, wait_count};

  skr_fifo #(
      .DEPTH(WAIT_DEPTH),
      .WIDTH(ROW_COUNT_W + $bits(keypoint_t))
  ) u_wait (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_flush(i_flush),
      .i_push (wait_push),
      .i_data ({res_first_row, i_res.kp}),
      .o_full (wait_full),
      .i_pop  (wait_pop),
      .o_data ({wait_first_row, wait_kp}),
      .o_empty(wait_empty),
      .o_count(wait_count)
  );

  // CONTROL
  logic       acc_allow;
  logic       acc_valid;
  logic       acc_ready;
  logic       core_idle;
  tile_row_t  core_oldest_row;
  row_t       rows_done;
  logic       stripe_end;
  row_count_t first_row;
  logic       ctrl_reserve_valid;
  row_count_t ctrl_reserve;

  assign acc_valid = !wait_empty && acc_allow;
  assign wait_pop  = acc_valid && acc_ready;

  skr_select_ctrl #(
      .ROW_COUNT_W(ROW_COUNT_W),
      .REACH      (REACH)
  ) u_ctrl (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_flush           (i_flush),
      .i_frame_h         (i_frame_h),
      .i_newest_row      (i_newest_row),
      .i_acc_valid       (!wait_empty),
      .i_acc_first_row   (wait_first_row),
      .i_acc_y           (wait_kp.y_det),
      .o_acc_allow       (acc_allow),
      .i_acc_take        (wait_pop),
      .i_oldest_valid    (oldest_cand_valid),
      .i_oldest_first_row(oldest_cand_first_row),
      .i_oldest_y_valid  (oldest_cand_y_valid),
      .i_oldest_y        (oldest_cand_y),
      .i_select_idle     (core_idle),
      .i_oldest_row      (core_oldest_row),
      .o_rows_done       (rows_done),
      .o_stripe_end      (stripe_end),
      .o_first_row       (first_row),
      .o_reserve_valid   (ctrl_reserve_valid),
      .o_reserve         (ctrl_reserve)
  );

  // CORE
  logic      core_kept_valid;
  logic      core_kept_ready;
  keypoint_t core_kept;

  skr_select_core #(
      .BUDGET_EN(BUDGET_EN)
  ) u_core (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_flush        (i_flush),
      .i_budget       (i_budget),
      .i_acc_valid    (acc_valid),
      .o_acc_ready    (acc_ready),
      .i_acc          (wait_kp),
      .i_rows_done    (rows_done),
      .i_stripe_end   (stripe_end),
      .o_kept_valid   (core_kept_valid),
      .i_kept_ready   (core_kept_ready),
      .o_kept         (core_kept),
      .o_drop_tile_cap(o_drop_tile_cap),
      .o_drop_budget  (o_drop_budget),
      .o_oldest_row   (core_oldest_row),
      .o_idle         (core_idle)
  );

  // OUTPUT REGISTER
  // The core holds one stripe at a time, so a kept keypoint takes the control's
  // stripe base as it leaves the core.
  logic       out_valid_r;
  keypoint_t  out_kp_r;
  row_count_t out_first_row_r;
  logic       out_load;

  assign core_kept_ready = !out_valid_r || i_kept_ready;
  assign out_load = core_kept_valid && core_kept_ready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) out_valid_r <= 1'b0;
    else if (core_kept_ready) out_valid_r <= core_kept_valid;
  end

  always_ff @(posedge i_clk) begin
    if (out_load) begin
      out_kp_r        <= core_kept;
      out_first_row_r <= first_row;
    end
  end

  assign o_kept_valid = out_valid_r;
  assign o_kept = out_kp_r;
  assign o_kept_first_row = out_first_row_r;

  // RESERVE
  // The oldest item inside is the first found from the output register back to the
  // candidate queue head. The row leaves from a register, which keeps it a clock longer.
  logic       reserve_valid;
  row_count_t reserve;
  logic       reserve_valid_r;
  row_count_t reserve_r;

  always_comb begin
    reserve_valid = 1'b1;
    if (out_valid_r) reserve = reserve_of(out_first_row_r, out_kp_r.y_det);
    else if (ctrl_reserve_valid) reserve = ctrl_reserve;
    else if (!wait_empty) reserve = reserve_of(wait_first_row, wait_kp.y_det);
    else begin
      reserve_valid = cand_reserve_valid;
      reserve = cand_reserve;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      reserve_valid_r <= 1'b0;
      reserve_r       <= '0;
    end else begin
      reserve_valid_r <= reserve_valid;
      reserve_r       <= reserve;
    end
  end

  assign o_reserve_valid = reserve_valid_r;
  assign o_reserve = reserve_r;

  // IDLE
  logic idle_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) idle_r <= 1'b1;
    else idle_r <= cand_rows_idle && wait_empty && !wait_push && core_idle && !acc_valid
        && !out_valid_r && !core_kept_valid;
  end

  assign o_idle = idle_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  a_kept_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
      o_kept_valid && !i_kept_ready && i_rst_n && !i_flush |=> o_kept_valid && $stable(
      o_kept
  ) && $stable(
      o_kept_first_row
  ))
  else $error("skr_select: kept keypoint withdrawn or changed while waiting");

  a_wait_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush) wait_push |-> !wait_full)
  else $error("skr_select: accepted keypoint with no room to wait");
`endif

endmodule
