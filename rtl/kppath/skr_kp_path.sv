// Keypoint path: candidates to records through the refiner, selector, orientation and descriptor.
module skr_kp_path
  import skr_pkg::*;
  import skr_window_pkg::row_count_t;
  import skr_refine_pkg::refine_res_t;
  import skr_refine_pkg::refine_outcome_e;
  import skr_refine_pkg::REFINE_ACCEPTED;
  import skr_select_pkg::tile_row_t;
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

  // CANDIDATE STRIPE BASES
  logic        cand_take;
  logic        res_valid;
  logic        res_ready;
  logic        res_take;
  refine_res_t res;
  row_count_t  res_first_row;
  logic        cand_reserve_valid;
  row_count_t  cand_reserve;
  logic        oldest_cand_valid;
  row_count_t  oldest_cand_first_row;
  logic        oldest_cand_y_valid;
  dim_t        oldest_cand_y;
  logic        cand_rows_idle;

  // A candidate passes in the clock after the refiner's ready, as the queue registers it.
  logic        cand_ready_prev_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) cand_ready_prev_r <= 1'b0;
    else cand_ready_prev_r <= o_cand_ready;
  end

  assign cand_take = i_cand_valid && cand_ready_prev_r;
  assign res_take  = res_valid && res_ready;

  skr_cand_rows #(
      .ROW_COUNT_W ($bits(row_count_t)),
      .QUEUE_DEPTH (CAND_QUEUE_DEPTH),
      .REFINE_DEPTH(skr_refine_pkg::NUM_SLOTS),
      .REACH       (KP_REACH)
  ) u_cand_rows (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_flush           (i_flush),
      .i_first_row       (first_row),
      .i_cand_pulse      (i_cand_pulse),
      .i_cand_valid      (i_cand_valid),
      .i_cand_take       (cand_take),
      .i_cand_y          (i_cand.y),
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

  // REFINER
  logic refine_idle;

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

  // BUDGET SELECTOR
  // With the budget off, accepted keypoints go straight to the keypoint queue and
  // its tile cap. With the budget on, the selector decides and the cap is off.
  logic       accepted;
  logic       budget_on;
  logic       push_valid;
  logic       push_ready;
  keypoint_t  push_kp;
  row_count_t push_first_row;
  logic       drop_budget;
  logic       select_tile_cap;
  logic       select_reserve_valid;
  row_count_t select_reserve;
  logic       select_idle;

  assign accepted = res_valid && res.outcome == REFINE_ACCEPTED;

  if (BUDGET_EN) begin : g_select
    logic       acc_allow;
    logic       acc_valid;
    logic       acc_ready;
    logic       acc_take;
    logic       kept_valid;
    keypoint_t  kept;
    tile_row_t  select_oldest_row;
    row_t       rows_done;
    logic       stripe_end;
    row_count_t select_first_row;
    logic       unit_idle;

    assign budget_on = (i_budget != '0);
    assign acc_valid = budget_on && accepted && acc_allow;
    assign acc_take  = acc_valid && acc_ready;

    skr_select #(
        .BUDGET_EN(BUDGET_EN)
    ) u_select (
        .i_clk          (i_clk),
        .i_rst_n        (i_rst_n),
        .i_flush        (i_flush),
        .i_budget       (i_budget),
        .i_acc_valid    (acc_valid),
        .o_acc_ready    (acc_ready),
        .i_acc          (res.kp),
        .i_rows_done    (rows_done),
        .i_stripe_end   (stripe_end),
        .o_kept_valid   (kept_valid),
        .i_kept_ready   (budget_on && push_ready),
        .o_kept         (kept),
        .o_drop_tile_cap(select_tile_cap),
        .o_drop_budget  (drop_budget),
        .o_oldest_row   (select_oldest_row),
        .o_idle         (unit_idle)
    );

    skr_select_ctrl #(
        .ROW_COUNT_W($bits(row_count_t)),
        .REACH      (KP_REACH)
    ) u_select_ctrl (
        .i_clk             (i_clk),
        .i_rst_n           (i_rst_n),
        .i_flush           (i_flush),
        .i_frame_h         (i_frame_h),
        .i_newest_row      (newest_row),
        .i_acc_valid       (accepted),
        .i_acc_first_row   (res_first_row),
        .i_acc_y           (res.kp.y_det),
        .o_acc_allow       (acc_allow),
        .i_acc_take        (acc_take),
        .i_oldest_valid    (oldest_cand_valid),
        .i_oldest_first_row(oldest_cand_first_row),
        .i_oldest_y_valid  (oldest_cand_y_valid),
        .i_oldest_y        (oldest_cand_y),
        .i_select_idle     (unit_idle),
        .i_oldest_row      (select_oldest_row),
        .o_rows_done       (rows_done),
        .o_stripe_end      (stripe_end),
        .o_first_row       (select_first_row),
        .o_reserve_valid   (select_reserve_valid),
        .o_reserve         (select_reserve)
    );

    assign select_idle    = unit_idle;
    assign push_valid     = budget_on ? kept_valid : accepted;
    assign push_kp        = budget_on ? kept : res.kp;
    assign push_first_row = budget_on ? select_first_row : res_first_row;
    assign res_ready      = budget_on ? (!accepted || acc_take) : push_ready;
  end else begin : g_no_select
    logic unused_oldest;

    assign unused_oldest = ^{oldest_cand_valid, oldest_cand_first_row, oldest_cand_y_valid,
        oldest_cand_y, i_budget};
    assign budget_on = 1'b0;
    assign drop_budget = 1'b0;
    assign select_tile_cap = 1'b0;
    assign select_reserve_valid = 1'b0;
    assign select_reserve = '0;
    assign select_idle = 1'b1;
    assign push_valid = accepted;
    assign push_kp = res.kp;
    assign push_first_row = res_first_row;
    assign res_ready = push_ready;
  end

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
      .i_cap_en        (!budget_on),
      .i_push_valid    (push_valid),
      .o_push_ready    (push_ready),
      .i_push_kp       (push_kp),
      .i_push_first_row(push_first_row),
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
      .i_cand_valid    (cand_reserve_valid),
      .i_cand_reserve  (cand_reserve),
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

  logic unused_level_det;

  assign unused_level_det = ^res.level_det;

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
  assign o_refined = res_take;
  assign o_refine_outcome = res.outcome;
  assign o_drop_tile_cap = drop_tile_cap || select_tile_cap;
  assign o_drop_budget = drop_budget;
  assign o_oriented = job_take && ori_job.peak == '0;
  assign o_busy = !ori_idle || !record_idle;
  assign o_idle = window_idle && cand_rows_idle && refine_idle && select_idle && kp_queue_idle &&
      ori_idle && retain_idle && record_idle && rec_rows_empty;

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
