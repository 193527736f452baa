// Keypoint path: candidates to records through the refiner, selector, orientation and descriptor.
module skr_kp_path
  import skr_pkg::*;
  import skr_window_pkg::row_count_t;
  import skr_refine_pkg::refine_res_t;
  import skr_refine_pkg::refine_outcome_e;
#(
    parameter bit DESC_EN   = 1'b1,
    parameter bit BUDGET_EN = 1'b1
) (
    input  logic                   i_clk,
    input  logic                   i_rst_n,
    input  logic                   i_flush,           // stop flush of every unit inside
    // SETTINGS OF THE PASS
    input  dim_t                   i_frame_w,
    input  dim_t                   i_frame_h,
    input  logic            [15:0] i_contrast,
    input  logic            [ 7:0] i_edge_ratio,
    input  logic            [ 3:0] i_budget,
    // GAUSSIAN STREAM
    input  logic                   i_freeze,
    input  logic                   i_g_valid,
    input  gauss_pair_t            i_g,
    output logic                   o_freeze_req,
    // CANDIDATE QUEUE HEAD
    input  logic                   i_cand_pulse,
    input  logic                   i_cand_valid,
    output logic                   o_cand_ready,
    input  cand_t                  i_cand,
    // RECORDS
    output logic                   o_rec_valid,
    input  logic                   i_rec_ready,
    output record_t                o_rec,
    output dim_t                   o_rec_y_det,       // detected octave row of the keypoint
    output row_count_t             o_rec_first_row,   // first stored row of its stripe
    // COUNTER EVENTS
    output logic                   o_refined,
    output refine_outcome_e        o_refine_outcome,
    output logic                   o_drop_tile_cap,
    output logic                   o_drop_budget,
    output logic                   o_drop_no_peak,
    output logic                   o_oriented,
    output logic                   o_busy,            // orientation or record work inside
    output logic                   o_idle
);

  localparam int unsigned KP_REACH = 34;  // rows a keypoint reads on either side of its own
  localparam int unsigned KP_QUEUE_DEPTH = 512;
  localparam int unsigned CAND_QUEUE_DEPTH = 64;
  localparam int unsigned RECORD_JOBS = 8;  // jobs the descriptor unit holds

  // WINDOW MEMORY
  row_count_t oldest_row;
  row_count_t newest_row;
  row_count_t first_row;
  row_count_t ori_first_row;
  row_count_t job_first_row;
  logic       window_idle;
  logic       desc_win_valid;
  logic       desc_win_ready;
  win_req_t   desc_win_req;
  logic       desc_rsp_valid;
  win_rsp_t   desc_rsp;
  logic       ori_win_valid;
  logic       ori_win_ready;
  win_req_t   ori_win_req;
  logic       ori_rsp_valid;
  win_rsp_t   ori_rsp;

  skr_window u_window (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_flush         (i_flush),
      .i_frame_w       (i_frame_w),
      .i_frame_h       (i_frame_h),
      .i_freeze        (i_freeze),
      .i_g_valid       (i_g_valid),
      .i_g             (i_g),
      .i_oldest_row    (oldest_row),
      .o_freeze_req    (o_freeze_req),
      .o_newest_row    (newest_row),
      .o_first_row     (first_row),
      .o_desc_ready    (desc_win_ready),
      .i_desc_valid    (desc_win_valid),
      .i_desc_req      (desc_win_req),
      .o_desc_rsp_valid(desc_rsp_valid),
      .o_desc_rsp      (desc_rsp),
      .o_ori_ready     (ori_win_ready),
      .i_ori_valid     (ori_win_valid),
      .i_ori_req       (ori_win_req),
      .o_ori_rsp_valid (ori_rsp_valid),
      .o_ori_rsp       (ori_rsp),
      .o_idle          (window_idle)
  );

  // REFINER
  logic        res_valid;
  logic        res_ready;
  refine_res_t res;
  logic        refine_idle;

  skr_refine u_refine (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_flush     (i_flush),
      .i_contrast  (i_contrast),
      .i_edge_ratio(i_edge_ratio),
      .i_cand_valid(i_cand_valid),
      .i_cand      (i_cand),
      .o_cand_ready(o_cand_ready),
      .o_res_valid (res_valid),
      .i_res_ready (res_ready),
      .o_res       (res),
      .o_idle      (refine_idle)
  );

  // A candidate passes in the clock after the refiner's ready, as the queue registers it.
  logic cand_ready_prev_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) cand_ready_prev_r <= 1'b0;
    else cand_ready_prev_r <= o_cand_ready;
  end

  // SELECTOR
  // Every refiner result passes through the selector, which applies the tile cap with
  // the budget off and the budget otherwise, so the keypoint queue's own cap stays off.
  logic       kept_valid;
  logic       kept_ready;
  keypoint_t  kept;
  row_count_t kept_first_row;
  logic       select_tile_cap;
  logic       select_reserve_valid;
  row_count_t select_reserve;
  logic       select_idle;

  skr_select #(
      .BUDGET_EN   (BUDGET_EN),
      .ROW_COUNT_W ($bits(row_count_t)),
      .CAND_DEPTH  (CAND_QUEUE_DEPTH),
      .REFINE_DEPTH(skr_refine_pkg::NUM_SLOTS),
      .REACH       (KP_REACH)
  ) u_select (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_flush         (i_flush),
      .i_frame_h       (i_frame_h),
      .i_budget        (i_budget),
      .i_first_row     (first_row),
      .i_newest_row    (newest_row),
      .i_cand_pulse    (i_cand_pulse),
      .i_cand_valid    (i_cand_valid),
      .i_cand_ready    (cand_ready_prev_r),
      .i_cand_y        (i_cand.y),
      .i_res_valid     (res_valid),
      .o_res_ready     (res_ready),
      .i_res           (res),
      .o_kept_valid    (kept_valid),
      .i_kept_ready    (kept_ready),
      .o_kept          (kept),
      .o_kept_first_row(kept_first_row),
      .o_drop_tile_cap (select_tile_cap),
      .o_drop_budget   (o_drop_budget),
      .o_reserve_valid (select_reserve_valid),
      .o_reserve       (select_reserve),
      .o_idle          (select_idle)
  );

  // KEYPOINT QUEUE
  logic       drop_tile_cap;
  logic       kp_valid;
  logic       kp_ready;
  keypoint_t  kp;
  logic       queue_reserve_valid;
  row_count_t queue_reserve;
  logic       kp_queue_idle;
  logic       ori_idle;

  skr_kp_queue #(
      .ROW_COUNT_W($bits(row_count_t)),
      .DEPTH(KP_QUEUE_DEPTH),
      .REACH(KP_REACH)
  ) u_kp_queue (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_flush         (i_flush),
      .i_frame_h       (i_frame_h),
      .i_cap_en        (1'b0),
      .i_push_valid    (kept_valid),
      .o_push_ready    (kept_ready),
      .i_push_kp       (kept),
      .i_push_first_row(kept_first_row),
      .o_drop_tile_cap (drop_tile_cap),
      .i_newest_row    (newest_row),
      .i_ori_idle      (ori_idle),
      .o_kp_valid      (kp_valid),
      .i_kp_ready      (kp_ready),
      .o_kp            (kp),
      .o_ori_first_row (ori_first_row),
      .o_reserve_valid (queue_reserve_valid),
      .o_reserve       (queue_reserve),
      .o_idle          (kp_queue_idle)
  );

  // ORIENTATION
  logic     ori_job_valid;
  logic     ori_job_ready;
  ori_job_t ori_job;

  skr_orient u_orient (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_flush       (i_flush),
      .i_frame_w     (i_frame_w),
      .i_frame_h     (i_frame_h),
      .i_kp_valid    (kp_valid),
      .o_kp_ready    (kp_ready),
      .i_kp          (kp),
      .i_first_row   (ori_first_row),
      .o_win_valid   (ori_win_valid),
      .i_win_ready   (ori_win_ready),
      .o_win_req     (ori_win_req),
      .i_rsp_valid   (ori_rsp_valid),
      .i_rsp         (ori_rsp),
      .o_job_valid   (ori_job_valid),
      .i_job_ready   (ori_job_ready),
      .o_job         (ori_job),
      .o_drop_no_peak(o_drop_no_peak),
      .o_idle        (ori_idle)
  );

  // ROW RETENTION
  logic job_allow;
  logic job_valid;
  logic job_ready;
  logic job_take;
  logic rec_take;
  logic retain_idle;

  assign job_valid     = ori_job_valid && job_allow;
  assign ori_job_ready = job_ready && job_allow;
  assign job_take      = ori_job_valid && ori_job_ready;
  assign rec_take      = o_rec_valid && i_rec_ready;

  skr_row_retain #(
      .ROW_COUNT_W($bits(row_count_t)),
      .JOB_DEPTH  (RECORD_JOBS),
      .REACH      (KP_REACH),
      .WIN_ROWS   (skr_window_pkg::WIN_ROWS)
  ) u_retain (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_flush         (i_flush),
      .i_newest_row    (newest_row),
      .i_first_row     (first_row),
      .i_ori_idle      (ori_idle),
      .i_ori_head_y    (ori_job.kp.y_det),
      .i_ori_first_row (ori_first_row),
      .i_job_valid     (ori_job_valid),
      .o_job_allow     (job_allow),
      .i_job_take      (job_take),
      .i_job_y         (ori_job.kp.y_det),
      .i_rec_take      (rec_take),
      .o_job_first_row (job_first_row),
      .i_queue_valid   (queue_reserve_valid),
      .i_queue_reserve (queue_reserve),
      .i_select_valid  (select_reserve_valid),
      .i_select_reserve(select_reserve),
      .o_oldest_row    (oldest_row),
      .o_idle          (retain_idle)
  );

  // RECORD UNIT
  logic record_idle;

  if (DESC_EN) begin : g_desc
    skr_desc u_desc (
        .i_clk      (i_clk),
        .i_rst_n    (i_rst_n),
        .i_flush    (i_flush),
        .i_frame_w  (i_frame_w),
        .i_frame_h  (i_frame_h),
        .i_job_valid(job_valid),
        .o_job_ready(job_ready),
        .i_job      (ori_job),
        .i_first_row(job_first_row),
        .o_win_valid(desc_win_valid),
        .i_win_ready(desc_win_ready),
        .o_win_req  (desc_win_req),
        .i_rsp_valid(desc_rsp_valid),
        .i_rsp      (desc_rsp),
        .o_rec_valid(o_rec_valid),
        .i_rec_ready(i_rec_ready),
        .o_rec      (o_rec),
        .o_idle     (record_idle)
    );
  end else begin : g_header
    logic unused_desc_port;

    assign unused_desc_port = ^{desc_win_ready, desc_rsp_valid, desc_rsp};
    assign desc_win_valid   = 1'b0;
    assign desc_win_req     = '0;

    skr_kp_record u_kp_record (
        .i_clk      (i_clk),
        .i_rst_n    (i_rst_n),
        .i_flush    (i_flush),
        .i_job_valid(job_valid),
        .o_job_ready(job_ready),
        .i_job      (ori_job),
        .o_rec_valid(o_rec_valid),
        .i_rec_ready(i_rec_ready),
        .o_rec      (o_rec),
        .o_idle     (record_idle)
    );
  end

  // RECORD ROWS
  // The record units do not carry the detected row or the stripe base. Records
  // leave in job order, so both wait here from the job's take to its record.
  localparam int unsigned REC_ROWS_W = DIM_W + $bits(row_count_t);

  logic rec_rows_full;
  logic rec_rows_empty;

  /* verilator lint_off PINCONNECTEMPTY */
  skr_fifo #(
      .DEPTH(RECORD_JOBS),
      .WIDTH(REC_ROWS_W)
  ) u_rec_rows (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_flush(i_flush),
      .i_push (job_take),
      .i_data ({ori_job.kp.y_det, ori_first_row}),
      .o_full (rec_rows_full),
      .i_pop  (rec_take),
      .o_data ({o_rec_y_det, o_rec_first_row}),
      .o_empty(rec_rows_empty),
      .o_count()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // EVENTS AND IDLE
  assign o_refined = res_valid && res_ready;
  assign o_refine_outcome = res.outcome;
  assign o_drop_tile_cap = drop_tile_cap || select_tile_cap;
  assign o_oriented = job_take && ori_job.peak == '0;
  assign o_busy = !ori_idle || !record_idle;
  assign o_idle = window_idle && refine_idle && select_idle && kp_queue_idle && ori_idle &&
      retain_idle && record_idle && rec_rows_empty;

  // ASSERTIONS
`ifndef SYNTHESIS
  a_rec_rows_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
      job_take |-> !rec_rows_full || rec_take)
  else $error("skr_kp_path: more jobs than the record rows hold");

  a_rec_rows_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
      o_rec_valid |-> !rec_rows_empty)
  else $error("skr_kp_path: record without its job");

  a_rec_first_row :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
      o_rec_valid |-> o_rec_first_row == job_first_row)
  else $error("skr_kp_path: record of another stripe than its jobs");
`endif

endmodule
