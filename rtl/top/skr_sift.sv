// Sikar-SIFT top: SIFT keypoint engine with an AXI4 manager and APB4 registers.
module skr_sift
  import skr_pkg::*;
  import skr_window_pkg::row_count_t;
  import skr_refine_pkg::refine_res_t;
  import skr_refine_pkg::REFINE_ACCEPTED;
  import skr_refine_pkg::REFINE_CONTRAST;
  import skr_refine_pkg::REFINE_EDGE;
  import skr_refine_pkg::REFINE_SINGULAR;
  import skr_refine_pkg::REFINE_UNSTABLE;
#(
    parameter bit DESC_EN   = 1'b1,
    parameter bit BUDGET_EN = 1'b1
) (
    input  logic                   i_clk,
    input  logic                   i_rst_n,
    // APB4
    input  logic                   i_psel,
    input  logic                   i_penable,
    input  logic                   i_pwrite,
    input  logic  [APB_ADDR_W-1:0] i_paddr,
    input  logic  [          31:0] i_pwdata,
    input  logic  [           3:0] i_pstrb,
    input  logic  [           2:0] i_pprot,
    output logic  [          31:0] o_prdata,
    output logic                   o_pready,
    output logic                   o_pslverr,
    // AXI4 read address
    output logic                   o_axi_arvalid,
    input  logic                   i_axi_arready,
    output logic  [  AXI_ID_W-1:0] o_axi_arid,
    output addr_t                  o_axi_araddr,
    output logic  [ AXI_LEN_W-1:0] o_axi_arlen,
    output logic  [           2:0] o_axi_arsize,
    output logic  [           1:0] o_axi_arburst,
    output logic                   o_axi_arlock,
    output logic  [           3:0] o_axi_arcache,
    output logic  [           2:0] o_axi_arprot,
    output logic  [           3:0] o_axi_arqos,
    // AXI4 read data
    input  logic                   i_axi_rvalid,
    output logic                   o_axi_rready,
    input  logic  [  AXI_ID_W-1:0] i_axi_rid,
    input  logic  [AXI_DATA_W-1:0] i_axi_rdata,
    input  logic  [           1:0] i_axi_rresp,
    input  logic                   i_axi_rlast,
    // AXI4 write address
    output logic                   o_axi_awvalid,
    input  logic                   i_axi_awready,
    output logic  [  AXI_ID_W-1:0] o_axi_awid,
    output addr_t                  o_axi_awaddr,
    output logic  [ AXI_LEN_W-1:0] o_axi_awlen,
    output logic  [           2:0] o_axi_awsize,
    output logic  [           1:0] o_axi_awburst,
    output logic                   o_axi_awlock,
    output logic  [           3:0] o_axi_awcache,
    output logic  [           2:0] o_axi_awprot,
    output logic  [           3:0] o_axi_awqos,
    // AXI4 write data
    output logic                   o_axi_wvalid,
    input  logic                   i_axi_wready,
    output logic  [AXI_DATA_W-1:0] o_axi_wdata,
    output logic  [AXI_STRB_W-1:0] o_axi_wstrb,
    output logic                   o_axi_wlast,
    // AXI4 write response
    input  logic                   i_axi_bvalid,
    output logic                   o_axi_bready,
    input  logic  [  AXI_ID_W-1:0] i_axi_bid,
    input  logic  [           1:0] i_axi_bresp,
    // Interrupt
    output logic                   o_irq
);

  localparam logic [3:0] AXI_CACHE_MODIFIABLE = 4'b0011;
  localparam int unsigned FREEZE_REQ_DETECT = 0;
  localparam int unsigned FREEZE_REQ_BASE = 1;
  localparam int unsigned FREEZE_REQ_WINDOW = 2;
  localparam int unsigned NUM_FREEZE_REQ = 3;
  localparam int unsigned FREEZE_FETCH = 0;
  localparam int unsigned FREEZE_FILTER = 1;
  localparam int unsigned FREEZE_DETECT = 2;
  localparam int unsigned FREEZE_BASE = 3;
  localparam int unsigned FREEZE_WINDOW = 4;
  localparam int unsigned NUM_FREEZE = 5;
  localparam int unsigned KP_REACH = 34;  // rows a keypoint reads on either side of its own
  localparam int unsigned KP_QUEUE_DEPTH = 512;
  localparam int unsigned CAND_QUEUE_DEPTH = 64;
  localparam int unsigned RECORD_JOBS = 8;  // jobs the descriptor unit holds

  // Counter slots follow the register map.
  function automatic int unsigned counter_slot(input logic [APB_ADDR_W-1:0] addr);
    return (int'(addr) - int'(REG_CNT_CANDIDATES)) >> 2;
  endfunction

  logic unused_prot;

  assign unused_prot = ^i_pprot;

  // REGISTERS
  logic                                  start;
  logic                                  abort;
  frame_cfg_t                            staged;
  logic                                  staged_format_ok;
  logic         [   NUM_BANKS-1:0]       staged_kernels_ok;
  logic                                  staged_settled;
  logic         [    AXI_ADDR_W:0]       stage_end;
  logic         [    AXI_ADDR_W:0]       ring_end;
  logic         [    AXI_ADDR_W:0]       in_end;
  logic         [    AXI_ADDR_W:0]       base_end          [MAX_OCTAVES-1:1];
  logic                                  frame_begin;
  logic                                  ring_clear;
  logic                                  refuse;
  cfg_code_e                             cfg_code;
  logic                                  busy;
  logic                                  held;
  logic                                  drain_wait;
  logic                                  done;
  logic         [     NUM_ERR-1:0]       err_set;
  frame_cfg_t                            cfg;
  kernel_bank_t [   NUM_BANKS-1:0]       kernels;
  logic         [            15:0]       rd_index;
  logic         [            15:0]       wr_index;
  logic         [NUM_COUNTERS-1:0][31:0] count_inc;
  logic         [             1:0]       octave;
  logic                                  merge_tied_low;

  // The sequencer has no merge phase yet, so STATUS.MERGE reads 0.
  assign merge_tied_low = 1'b0;

  skr_regs #(
      .DESC_EN  (DESC_EN),
      .BUDGET_EN(BUDGET_EN)
  ) u_regs (
      .i_clk              (i_clk),
      .i_rst_n            (i_rst_n),
      .i_psel             (i_psel),
      .i_penable          (i_penable),
      .i_pwrite           (i_pwrite),
      .i_paddr            (i_paddr),
      .i_pwdata           (i_pwdata),
      .i_pstrb            (i_pstrb),
      .o_prdata           (o_prdata),
      .o_pready           (o_pready),
      .o_pslverr          (o_pslverr),
      .o_start            (start),
      .o_abort            (abort),
      .o_staged           (staged),
      .o_staged_format_ok (staged_format_ok),
      .o_staged_kernels_ok(staged_kernels_ok),
      .o_staged_settled   (staged_settled),
      .o_stage_end        (stage_end),
      .o_ring_end         (ring_end),
      .o_in_end           (in_end),
      .o_base_end         (base_end),
      .i_begin            (frame_begin),
      .i_ring_clear       (ring_clear),
      .i_refuse           (refuse),
      .i_cfg_code         (cfg_code),
      .i_busy             (busy),
      .i_held             (held),
      .i_drain_wait       (drain_wait),
      .i_merge            (merge_tied_low),
      .i_octave           (octave),
      .i_done             (done),
      .i_err_set          (err_set),
      .o_cfg              (cfg),
      .o_kernels          (kernels),
      .o_rd_index         (rd_index),
      .i_wr_index         (wr_index),
      .i_count_inc        (count_inc),
      .o_irq              (o_irq)
  );

  // SEQUENCER
  logic               rd_error;
  logic               wr_error;
  logic               cmd_valid;
  logic               cmd_ready;
  stripe_cmd_t        cmd;
  dim_t               frame_w;
  dim_t               frame_h;
  logic               bank;
  logic               base_write;
  addr_t              base_addr;
  logic        [23:0] base_pitch;
  logic               bus_idle;
  logic               front_idle;
  logic               front_flush;
  logic               front_rst_n;
  logic               stop;
  logic               stop_rewind;
  logic               pair_taken;
  logic        [31:0] front_cycles_inc;

  skr_seq u_seq (
      .i_clk              (i_clk),
      .i_rst_n            (i_rst_n),
      .i_start            (start),
      .i_abort            (abort),
      .i_staged           (staged),
      .i_staged_format_ok (staged_format_ok),
      .i_staged_kernels_ok(staged_kernels_ok),
      .i_staged_settled   (staged_settled),
      .i_stage_end        (stage_end),
      .i_ring_end         (ring_end),
      .i_in_end           (in_end),
      .i_base_end         (base_end),
      .i_cfg              (cfg),
      .i_rd_index         (rd_index),
      .i_wr_index         (wr_index),
      .o_begin            (frame_begin),
      .o_ring_clear       (ring_clear),
      .o_refuse           (refuse),
      .o_cfg_code         (cfg_code),
      .o_busy             (busy),
      .o_held             (held),
      .o_drain_wait       (drain_wait),
      .o_done             (done),
      .o_err_set          (err_set),
      .i_rd_error         (rd_error),
      .i_wr_error         (wr_error),
      .o_cmd_valid        (cmd_valid),
      .i_cmd_ready        (cmd_ready),
      .o_cmd              (cmd),
      .o_octave           (octave),
      .o_frame_w          (frame_w),
      .o_frame_h          (frame_h),
      .o_bank             (bank),
      .o_base_write       (base_write),
      .o_base_addr        (base_addr),
      .o_base_pitch       (base_pitch),
      .i_bus_idle         (bus_idle),
      .i_front_idle       (front_idle),
      .o_front_flush      (front_flush),
      .o_stop             (stop),
      .o_stop_rewind      (stop_rewind),
      .i_pair_taken       (pair_taken),
      .o_front_cycles_inc (front_cycles_inc)
  );

  // FREEZE
  logic [NUM_FREEZE_REQ-1:0] freeze_req;
  logic [    NUM_FREEZE-1:0] freeze;

  skr_freeze #(
      .NUM_REQ   (NUM_FREEZE_REQ),
      .NUM_COPIES(NUM_FREEZE)
  ) u_freeze (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .i_req   (freeze_req),
      .o_freeze(freeze)
  );

  // FRONT RESET
  // A stopped frame can leave a part of a row or a keypoint anywhere from the
  // filter bank to the record unit, so the sequencer resets them before the
  // next frame.
  // The reset is held for two clocks. A one-clock pulse from a flop ends in the
  // time step of its only edge, so a pipeline check would start an attempt on
  // that edge and then find the stage flushed.
  logic flush_hold_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) flush_hold_r <= 1'b0;
    else flush_hold_r <= front_flush;
  end

  assign front_rst_n = i_rst_n && !front_flush && !flush_hold_r;

  // FETCHER
  logic      fetch_idle;
  logic      pix_valid;
  pix_pair_t pix;

  skr_fetch u_fetch (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_cmd_valid  (cmd_valid),
      .o_cmd_ready  (cmd_ready),
      .i_cmd        (cmd),
      .i_stop       (stop),
      .o_idle       (fetch_idle),
      .o_rd_error   (rd_error),
      .o_axi_arvalid(o_axi_arvalid),
      .i_axi_arready(i_axi_arready),
      .o_axi_araddr (o_axi_araddr),
      .o_axi_arlen  (o_axi_arlen),
      .i_axi_rvalid (i_axi_rvalid),
      .o_axi_rready (o_axi_rready),
      .i_axi_rid    (i_axi_rid),
      .i_axi_rdata  (i_axi_rdata),
      .i_axi_rresp  (i_axi_rresp),
      .i_axi_rlast  (i_axi_rlast),
      .i_freeze     (freeze[FREEZE_FETCH]),
      .o_pix_valid  (pix_valid),
      .o_pix        (pix)
  );

  assign o_axi_arid    = AXI_READ_ID;
  assign o_axi_arsize  = AXI_SIZE_16B;
  assign o_axi_arburst = AXI_BURST_INCR;
  assign o_axi_arlock  = 1'b0;
  assign o_axi_arcache = AXI_CACHE_MODIFIABLE;
  assign o_axi_arprot  = '0;
  assign o_axi_arqos   = '0;

  assign pair_taken = pix_valid && !freeze[FREEZE_FETCH];

  // FILTER BANK
  logic        g_valid;
  gauss_pair_t g;
  logic        filter_idle;

  skr_filter_bank u_filter (
      .i_clk      (i_clk),
      .i_rst_n    (front_rst_n),
      .i_freeze   (freeze[FREEZE_FILTER]),
      .i_kernels  (kernels[bank]),
      .i_pix_valid(pix_valid),
      .i_pix      (pix),
      .o_g_valid  (g_valid),
      .o_g        (g),
      .o_idle     (filter_idle)
  );

  // DETECTOR
  logic  cand_pulse;
  logic  detect_idle;
  logic  cand_valid;
  logic  cand_ready;
  cand_t cand;

  skr_detect u_detect (
      .i_clk       (i_clk),
      .i_rst_n     (front_rst_n),
      .i_freeze    (freeze[FREEZE_DETECT]),
      .i_frame_w   (frame_w),
      .i_frame_h   (frame_h),
      .i_octave    (octave),
      .i_contrast  (cfg.contrast),
      .i_g_valid   (g_valid),
      .i_g         (g),
      .o_freeze_req(freeze_req[FREEZE_REQ_DETECT]),
      .o_cand_pulse(cand_pulse),
      .o_idle      (detect_idle),
      .o_cand_valid(cand_valid),
      .o_cand      (cand),
      .i_cand_ready(cand_ready)
  );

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
      .i_rst_n         (front_rst_n),
      .i_frame_w       (frame_w),
      .i_frame_h       (frame_h),
      .i_freeze        (freeze[FREEZE_WINDOW]),
      .i_g_valid       (g_valid),
      .i_g             (g),
      .i_oldest_row    (oldest_row),
      .o_freeze_req    (freeze_req[FREEZE_REQ_WINDOW]),
      .o_newest_row    (newest_row),
      .o_first_row     (first_row),
      .o_desc_ready    (desc_win_ready),
      .i_desc_valid    (desc_win_valid),
      .i_desc_req      (desc_win_req),
      .i_desc_first_row(job_first_row),
      .o_desc_rsp_valid(desc_rsp_valid),
      .o_desc_rsp      (desc_rsp),
      .o_ori_ready     (ori_win_ready),
      .i_ori_valid     (ori_win_valid),
      .i_ori_req       (ori_win_req),
      .i_ori_first_row (ori_first_row),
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

  assign cand_take = cand_valid && cand_ready;
  assign res_take  = res_valid && res_ready;

  skr_cand_rows #(
      .ROW_COUNT_W ($bits(row_count_t)),
      .QUEUE_DEPTH (CAND_QUEUE_DEPTH),
      .REFINE_DEPTH(skr_refine_pkg::NUM_SLOTS),
      .REACH       (KP_REACH)
  ) u_cand_rows (
      .i_clk             (i_clk),
      .i_rst_n           (front_rst_n),
      .i_first_row       (first_row),
      .i_cand_pulse      (cand_pulse),
      .i_cand_valid      (cand_valid),
      .i_cand_take       (cand_take),
      .i_cand_y          (cand.y),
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
      .i_rst_n     (front_rst_n),
      .i_contrast  (cfg.contrast),
      .i_edge_ratio(cfg.edge_ratio),
      .i_cand_valid(cand_valid),
      .i_cand      (cand),
      .o_cand_ready(cand_ready),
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
    logic       kept_take;
    keypoint_t  kept;
    row_t       rows_done;
    logic       select_flush;
    row_count_t select_first_row;
    logic       unit_idle;

    assign budget_on = (cfg.budget != '0);
    assign acc_valid = budget_on && accepted && acc_allow;
    assign acc_take  = acc_valid && acc_ready;
    assign kept_take = kept_valid && push_ready;

    skr_select #(
        .BUDGET_EN(BUDGET_EN)
    ) u_select (
        .i_clk          (i_clk),
        .i_rst_n        (front_rst_n),
        .i_budget       (cfg.budget),
        .i_acc_valid    (acc_valid),
        .o_acc_ready    (acc_ready),
        .i_acc          (res.kp),
        .i_rows_done    (rows_done),
        .i_flush        (select_flush),
        .o_kept_valid   (kept_valid),
        .i_kept_ready   (budget_on && push_ready),
        .o_kept         (kept),
        .o_drop_tile_cap(select_tile_cap),
        .o_drop_budget  (drop_budget),
        .o_idle         (unit_idle)
    );

    skr_select_ctrl #(
        .ROW_COUNT_W($bits(row_count_t)),
        .REACH      (KP_REACH)
    ) u_select_ctrl (
        .i_clk             (i_clk),
        .i_rst_n           (front_rst_n),
        .i_frame_h         (frame_h),
        .i_newest_row      (newest_row),
        .i_acc_valid       (accepted),
        .i_acc_first_row   (res_first_row),
        .i_acc_x           (res.kp.x_det),
        .i_acc_y           (res.kp.y_det),
        .i_budget          (cfg.budget),
        .o_acc_allow       (acc_allow),
        .i_acc_take        (acc_take),
        .i_oldest_valid    (oldest_cand_valid),
        .i_oldest_first_row(oldest_cand_first_row),
        .i_oldest_y_valid  (oldest_cand_y_valid),
        .i_oldest_y        (oldest_cand_y),
        .i_select_idle     (unit_idle),
        .i_kept_take       (kept_take),
        .i_kept_y          (kept.y_det),
        .o_rows_done       (rows_done),
        .o_flush           (select_flush),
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
        oldest_cand_y};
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
      .i_rst_n         (front_rst_n),
      .i_frame_h       (frame_h),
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
  logic     drop_no_peak;

  skr_orient u_orient (
      .i_clk         (i_clk),
      .i_rst_n       (front_rst_n),
      .i_frame_w     (frame_w),
      .i_frame_h     (frame_h),
      .i_kp_valid    (kp_valid),
      .o_kp_ready    (kp_ready),
      .i_kp          (kp),
      .o_win_valid   (ori_win_valid),
      .i_win_ready   (ori_win_ready),
      .o_win_req     (ori_win_req),
      .i_rsp_valid   (ori_rsp_valid),
      .i_rsp         (ori_rsp),
      .o_job_valid   (ori_job_valid),
      .i_job_ready   (ori_job_ready),
      .o_job         (ori_job),
      .o_drop_no_peak(drop_no_peak),
      .o_idle        (ori_idle)
  );

  // ROW RETENTION
  logic    job_allow;
  logic    job_valid;
  logic    job_ready;
  logic    job_take;
  logic    rec_valid;
  logic    rec_ready;
  logic    rec_take;
  record_t rec;
  logic    retain_idle;

  assign job_valid     = ori_job_valid && job_allow;
  assign ori_job_ready = job_ready && job_allow;
  assign job_take      = ori_job_valid && ori_job_ready;
  assign rec_take      = rec_valid && rec_ready;

  skr_row_retain #(
      .ROW_COUNT_W($bits(row_count_t)),
      .JOB_DEPTH  (RECORD_JOBS),
      .REACH      (KP_REACH),
      .WIN_ROWS   (skr_window_pkg::WIN_ROWS)
  ) u_retain (
      .i_clk           (i_clk),
      .i_rst_n         (front_rst_n),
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
        .i_rst_n    (front_rst_n),
        .i_frame_w  (frame_w),
        .i_frame_h  (frame_h),
        .i_job_valid(job_valid),
        .o_job_ready(job_ready),
        .i_job      (ori_job),
        .o_win_valid(desc_win_valid),
        .i_win_ready(desc_win_ready),
        .o_win_req  (desc_win_req),
        .i_rsp_valid(desc_rsp_valid),
        .i_rsp      (desc_rsp),
        .o_rec_valid(rec_valid),
        .i_rec_ready(rec_ready),
        .o_rec      (rec),
        .o_idle     (record_idle)
    );
  end else begin : g_header
    logic unused_desc_port;

    assign unused_desc_port = ^{desc_win_ready, desc_rsp_valid, desc_rsp};
    assign desc_win_valid   = 1'b0;
    assign desc_win_req     = '0;

    skr_kp_record u_kp_record (
        .i_clk      (i_clk),
        .i_rst_n    (front_rst_n),
        .i_job_valid(job_valid),
        .o_job_ready(job_ready),
        .i_job      (ori_job),
        .o_rec_valid(rec_valid),
        .i_rec_ready(rec_ready),
        .o_rec      (rec),
        .o_idle     (record_idle)
    );
  end

  logic unused_level_det;

  assign unused_level_det = ^res.level_det;

  // RING WRITER
  logic                   ring_idle;
  logic                   rec_job;
  logic                   rec_visible;
  logic                   drop_full;
  logic                   ring_wr_error;
  logic  [          31:0] drop_error_count;
  logic                   drop_error_valid;
  logic  [          15:0] unused_issued_index;
  logic                   ring_aw_valid;
  logic                   ring_aw_ready;
  addr_t                  ring_aw_addr;
  logic  [ AXI_LEN_W-1:0] ring_aw_len;
  logic                   ring_w_valid;
  logic                   ring_w_ready;
  logic  [AXI_DATA_W-1:0] ring_w_data;
  logic  [AXI_STRB_W-1:0] ring_w_strb;
  logic                   ring_w_last;
  logic                   ring_b_valid;
  logic                   ring_b_error;

  skr_ring_writer #(
      .DESC_EN(DESC_EN)
  ) u_ring_writer (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_rec_valid       (rec_valid),
      .o_rec_ready       (rec_ready),
      .i_rec             (rec),
      .i_ring_base       (cfg.ring_base),
      .i_ring_size       (cfg.ring_size),
      .i_ring_clear      (ring_clear),
      .i_rd_index        (rd_index),
      .i_stop            (stop),
      .i_stop_rewind     (stop_rewind),
      .o_wr_index        (wr_index),
      .o_issued_index    (unused_issued_index),
      .o_idle            (ring_idle),
      .o_job             (rec_job),
      .o_visible         (rec_visible),
      .o_drop_full       (drop_full),
      .o_wr_error        (ring_wr_error),
      .o_drop_error_count(drop_error_count),
      .o_drop_error_valid(drop_error_valid),
      .o_aw_valid        (ring_aw_valid),
      .i_aw_ready        (ring_aw_ready),
      .o_aw_addr         (ring_aw_addr),
      .o_aw_len          (ring_aw_len),
      .o_w_valid         (ring_w_valid),
      .i_w_ready         (ring_w_ready),
      .o_w_data          (ring_w_data),
      .o_w_strb          (ring_w_strb),
      .o_w_last          (ring_w_last),
      .i_b_valid         (ring_b_valid),
      .i_b_error         (ring_b_error)
  );

  // BASE WRITER
  logic                   base_idle;
  logic                   base_wr_error;
  logic                   base_aw_valid;
  logic                   base_aw_ready;
  addr_t                  base_aw_addr;
  logic  [ AXI_LEN_W-1:0] base_aw_len;
  logic                   base_w_valid;
  logic                   base_w_ready;
  logic  [AXI_DATA_W-1:0] base_w_data;
  logic  [AXI_STRB_W-1:0] base_w_strb;
  logic                   base_w_last;
  logic                   base_b_valid;
  logic                   base_b_error;

  skr_base_writer u_base_writer (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_enable    (base_write),
      .i_base_addr (base_addr),
      .i_base_pitch(base_pitch),
      .i_stop      (stop),
      .i_freeze    (freeze[FREEZE_BASE]),
      .i_g_valid   (g_valid),
      .i_g         (g),
      .o_freeze_req(freeze_req[FREEZE_REQ_BASE]),
      .o_idle      (base_idle),
      .o_wr_error  (base_wr_error),
      .o_aw_valid  (base_aw_valid),
      .i_aw_ready  (base_aw_ready),
      .o_aw_addr   (base_aw_addr),
      .o_aw_len    (base_aw_len),
      .o_w_valid   (base_w_valid),
      .i_w_ready   (base_w_ready),
      .o_w_data    (base_w_data),
      .o_w_strb    (base_w_strb),
      .o_w_last    (base_w_last),
      .i_b_valid   (base_b_valid),
      .i_b_error   (base_b_error)
  );

  // WRITE ARBITER
  skr_axi_wr_arb u_wr_arb (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_base_aw_valid(base_aw_valid),
      .o_base_aw_ready(base_aw_ready),
      .i_base_aw_addr (base_aw_addr),
      .i_base_aw_len  (base_aw_len),
      .i_base_w_valid (base_w_valid),
      .o_base_w_ready (base_w_ready),
      .i_base_w_data  (base_w_data),
      .i_base_w_strb  (base_w_strb),
      .i_base_w_last  (base_w_last),
      .o_base_b_valid (base_b_valid),
      .o_base_b_error (base_b_error),
      .i_ring_aw_valid(ring_aw_valid),
      .o_ring_aw_ready(ring_aw_ready),
      .i_ring_aw_addr (ring_aw_addr),
      .i_ring_aw_len  (ring_aw_len),
      .i_ring_w_valid (ring_w_valid),
      .o_ring_w_ready (ring_w_ready),
      .i_ring_w_data  (ring_w_data),
      .i_ring_w_strb  (ring_w_strb),
      .i_ring_w_last  (ring_w_last),
      .o_ring_b_valid (ring_b_valid),
      .o_ring_b_error (ring_b_error),
      .o_axi_awvalid  (o_axi_awvalid),
      .i_axi_awready  (i_axi_awready),
      .o_axi_awaddr   (o_axi_awaddr),
      .o_axi_awlen    (o_axi_awlen),
      .o_axi_wvalid   (o_axi_wvalid),
      .i_axi_wready   (i_axi_wready),
      .o_axi_wdata    (o_axi_wdata),
      .o_axi_wstrb    (o_axi_wstrb),
      .o_axi_wlast    (o_axi_wlast),
      .i_axi_bvalid   (i_axi_bvalid),
      .o_axi_bready   (o_axi_bready),
      .i_axi_bid      (i_axi_bid),
      .i_axi_bresp    (i_axi_bresp)
  );

  assign wr_error = ring_wr_error || base_wr_error;

  assign o_axi_awid = AXI_WRITE_ID;
  assign o_axi_awsize = AXI_SIZE_16B;
  assign o_axi_awburst = AXI_BURST_INCR;
  assign o_axi_awlock = 1'b0;
  assign o_axi_awcache = AXI_CACHE_MODIFIABLE;
  assign o_axi_awprot = '0;
  assign o_axi_awqos = '0;

  // PASS END
  assign bus_idle = fetch_idle && base_idle && ring_idle;
  assign front_idle = filter_idle && detect_idle && !cand_valid && window_idle && cand_rows_idle &&
      refine_idle && select_idle && kp_queue_idle && ori_idle && retain_idle && record_idle;

  // COUNTER EVENTS
  always_comb begin
    count_inc = '0;
    count_inc[counter_slot(REG_CNT_CANDIDATES)] = 32'(cand_pulse);
    count_inc[counter_slot(REG_CNT_ACCEPTED)] = 32'(res_take && res.outcome == REFINE_ACCEPTED);
    count_inc[counter_slot(REG_CNT_REJ_CONTRAST)] = 32'(res_take && res.outcome == REFINE_CONTRAST);
    count_inc[counter_slot(REG_CNT_REJ_EDGE)] = 32'(res_take && res.outcome == REFINE_EDGE);
    count_inc[counter_slot(REG_CNT_REJ_SINGULAR)] = 32'(res_take && res.outcome == REFINE_SINGULAR);
    count_inc[counter_slot(REG_CNT_REJ_UNSTABLE)] = 32'(res_take && res.outcome == REFINE_UNSTABLE);
    count_inc[counter_slot(REG_CNT_DROP_TILE_CAP)] = 32'(drop_tile_cap || select_tile_cap);
    count_inc[counter_slot(REG_CNT_DROP_BUDGET)] = 32'(drop_budget);
    count_inc[counter_slot(REG_CNT_DROP_NO_PEAK)] = 32'(drop_no_peak);
    count_inc[counter_slot(REG_CNT_ORIENTED)] = 32'(job_take && ori_job.peak == '0);
    count_inc[counter_slot(REG_CNT_DROP_RING_FULL)] = 32'(drop_full);
    count_inc[counter_slot(REG_CNT_DROP_ERROR)] = drop_error_valid ? drop_error_count : '0;
    count_inc[counter_slot(REG_CNT_RECORD_JOBS)] = 32'(rec_job);
    count_inc[counter_slot(REG_CNT_RECORDS)] = 32'(rec_visible);
    count_inc[counter_slot(REG_CNT_CYCLES)] = 32'(busy);
    count_inc[counter_slot(REG_CNT_FRONT_PAIRS)] = 32'(pair_taken);
    count_inc[counter_slot(REG_CNT_FRONT_CYCLES)] = front_cycles_inc;
    count_inc[counter_slot(REG_CNT_KP_CYCLES)] = 32'(!ori_idle || !record_idle);
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  logic [AXI_ADDR_W+AXI_LEN_W-1:0] ar_payload;
  logic [AXI_ADDR_W+AXI_LEN_W-1:0] aw_payload;
  logic [ AXI_DATA_W+AXI_STRB_W:0] w_payload;

  assign ar_payload = {o_axi_araddr, o_axi_arlen};
  assign aw_payload = {o_axi_awaddr, o_axi_awlen};
  assign w_payload  = {o_axi_wdata, o_axi_wstrb, o_axi_wlast};

  a_ar_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_axi_arvalid && !i_axi_arready |=> o_axi_arvalid && ar_payload == $past(
      ar_payload
  ))
  else $error("skr_sift: AR changed before it was accepted");

  a_aw_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_axi_awvalid && !i_axi_awready |=> o_axi_awvalid && aw_payload == $past(
      aw_payload
  ))
  else $error("skr_sift: AW changed before it was accepted");

  a_w_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_axi_wvalid && !i_axi_wready |=> o_axi_wvalid && w_payload == $past(
      w_payload
  ))
  else $error("skr_sift: W changed before it was accepted");

  a_no_read_when_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !busy |-> !o_axi_arvalid)
  else $error("skr_sift: read request while no frame runs");

  a_no_write_when_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !busy |-> !o_axi_awvalid)
  else $error("skr_sift: write request while no frame runs");

  a_ar_no_4k_cross :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_axi_arvalid |-> (32'(o_axi_araddr[11:0]) + (32'(o_axi_arlen) + 1) * BEAT_BYTES <= AXI_BOUNDARY))
  else $error("skr_sift: read burst crosses 4 KB");

  a_aw_no_4k_cross :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_axi_awvalid |-> (32'(o_axi_awaddr[11:0]) + (32'(o_axi_awlen) + 1) * BEAT_BYTES <= AXI_BOUNDARY))
  else $error("skr_sift: write burst crosses 4 KB");
`endif

endmodule
