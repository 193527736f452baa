// Sikar-SIFT top: SIFT keypoint engine with an AXI4 manager and APB4 registers.
module skr_sift
  import skr_pkg::*;
  import skr_window_pkg::row_count_t;
  import skr_refine_pkg::refine_outcome_e;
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
  localparam int unsigned KP_COUNT_W = 12;  // accepted keypoints inside the keypoint path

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
  logic                                  merge;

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
      .i_merge            (merge),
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
  logic               flush;
  logic               stop;
  logic               stop_rewind;
  logic               pair_taken;
  logic        [31:0] front_cycles_inc;
  logic               pass_start;
  logic               merge_start;
  logic               merge_phase;
  logic               merge_busy;
  logic               stage_full;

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
      .o_flush            (flush),
      .o_stop             (stop),
      .o_stop_rewind      (stop_rewind),
      .o_pass_start       (pass_start),
      .o_merge_start      (merge_start),
      .o_merge            (merge),
      .o_merge_phase      (merge_phase),
      .i_merge_busy       (merge_busy),
      .i_stage_full       (stage_full),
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

  // FETCHER
  logic                      fetch_idle;
  logic                      fetch_rd_error;
  logic                      fetch_ar_valid;
  addr_t                     fetch_ar_addr;
  logic      [AXI_LEN_W-1:0] fetch_ar_len;
  logic                      pix_valid;
  pix_pair_t                 pix;

  skr_fetch u_fetch (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_cmd_valid  (cmd_valid),
      .o_cmd_ready  (cmd_ready),
      .i_cmd        (cmd),
      .i_stop       (stop),
      .o_idle       (fetch_idle),
      .o_rd_error   (fetch_rd_error),
      .o_axi_arvalid(fetch_ar_valid),
      .i_axi_arready(i_axi_arready && !merge_phase),
      .o_axi_araddr (fetch_ar_addr),
      .o_axi_arlen  (fetch_ar_len),
      .i_axi_rvalid (i_axi_rvalid && !merge_phase),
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
      .i_rst_n    (i_rst_n),
      .i_flush    (flush),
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
      .i_rst_n     (i_rst_n),
      .i_flush     (flush),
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

  // KEYPOINT PATH
  logic            rec_valid;
  logic            rec_ready;
  record_t         rec;
  dim_t            rec_y_det;
  row_count_t      rec_first_row;
  logic            refined;
  refine_outcome_e refine_outcome;
  logic            drop_tile_cap;
  logic            drop_budget;
  logic            drop_no_peak;
  logic            oriented;
  logic            kp_busy;
  logic            kp_idle;

  skr_kp_path #(
      .DESC_EN  (DESC_EN),
      .BUDGET_EN(BUDGET_EN)
  ) u_kp_path (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_flush         (flush),
      .i_frame_w       (frame_w),
      .i_frame_h       (frame_h),
      .i_contrast      (cfg.contrast),
      .i_edge_ratio    (cfg.edge_ratio),
      .i_budget        (cfg.budget),
      .i_freeze        (freeze[FREEZE_WINDOW]),
      .i_g_valid       (g_valid),
      .i_g             (g),
      .o_freeze_req    (freeze_req[FREEZE_REQ_WINDOW]),
      .i_cand_pulse    (cand_pulse),
      .i_cand_valid    (cand_valid),
      .o_cand_ready    (cand_ready),
      .i_cand          (cand),
      .o_rec_valid     (rec_valid),
      .i_rec_ready     (rec_ready),
      .o_rec           (rec),
      .o_rec_y_det     (rec_y_det),
      .o_rec_first_row (rec_first_row),
      .o_refined       (refined),
      .o_refine_outcome(refine_outcome),
      .o_drop_tile_cap (drop_tile_cap),
      .o_drop_budget   (drop_budget),
      .o_drop_no_peak  (drop_no_peak),
      .o_oriented      (oriented),
      .o_busy          (kp_busy),
      .o_idle          (kp_idle)
  );

  // RECORD MERGE
  logic                   merge_idle;
  logic                   slot_req;
  logic                   slot_grant;
  logic                   copy_valid;
  logic                   copy_take;
  logic                   beat_valid;
  logic                   beat_ready;
  logic  [AXI_DATA_W-1:0] beat_data;
  logic                   stage_aw_valid;
  logic                   stage_aw_ready;
  addr_t                  stage_aw_addr;
  logic  [ AXI_LEN_W-1:0] stage_aw_len;
  logic                   stage_w_valid;
  logic                   stage_w_ready;
  logic  [AXI_DATA_W-1:0] stage_w_data;
  logic  [AXI_STRB_W-1:0] stage_w_strb;
  logic                   stage_w_last;
  logic                   stage_wr_error;
  logic                   merge_ar_valid;
  addr_t                  merge_ar_addr;
  logic  [ AXI_LEN_W-1:0] merge_ar_len;
  logic                   merge_rd_error;
  logic                   record_job;
  logic  [          31:0] drop_stage;
  logic  [          31:0] merge_drop_count;
  logic                   merge_drop_valid;
  logic                   rec_b_valid;
  logic                   rec_b_error;

  skr_merge #(
      .DESC_EN    (DESC_EN),
      .ROW_COUNT_W($bits(row_count_t))
  ) u_merge (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_stage_base      (cfg.stage_base),
      .i_stage_size      (cfg.stage_size),
      .i_pass_start      (pass_start),
      .i_merge_start     (merge_start),
      .o_merge_busy      (merge_busy),
      .i_stop            (stop),
      .i_stop_rewind     (stop_rewind),
      .o_idle            (merge_idle),
      .i_rec_valid       (rec_valid),
      .o_rec_ready       (rec_ready),
      .i_rec             (rec),
      .i_rec_row         (rec_y_det),
      .i_rec_first_row   (rec_first_row),
      .o_slot_req        (slot_req),
      .i_slot_grant      (slot_grant),
      .o_copy_valid      (copy_valid),
      .i_copy_take       (copy_take),
      .o_beat_valid      (beat_valid),
      .i_beat_ready      (beat_ready),
      .o_beat_data       (beat_data),
      .o_aw_valid        (stage_aw_valid),
      .i_aw_ready        (stage_aw_ready),
      .o_aw_addr         (stage_aw_addr),
      .o_aw_len          (stage_aw_len),
      .o_w_valid         (stage_w_valid),
      .i_w_ready         (stage_w_ready),
      .o_w_data          (stage_w_data),
      .o_w_strb          (stage_w_strb),
      .o_w_last          (stage_w_last),
      .i_b_valid         (rec_b_valid && !merge_phase),
      .i_b_error         (rec_b_error),
      .o_wr_error        (stage_wr_error),
      .o_ar_valid        (merge_ar_valid),
      .i_ar_ready        (i_axi_arready && merge_phase),
      .o_ar_addr         (merge_ar_addr),
      .o_ar_len          (merge_ar_len),
      .i_r_valid         (i_axi_rvalid && merge_phase),
      .i_r_id            (i_axi_rid),
      .i_r_data          (i_axi_rdata),
      .i_r_resp          (i_axi_rresp),
      .i_r_last          (i_axi_rlast),
      .o_rd_error        (merge_rd_error),
      .o_record_job      (record_job),
      .o_drop_stage      (drop_stage),
      .o_stage_full      (stage_full),
      .o_drop_error_count(merge_drop_count),
      .o_drop_error_valid(merge_drop_valid)
  );

  // Stripe reads and staging reads never overlap in time, so they share AR,
  // chosen by the phase.
  assign o_axi_arvalid = merge_phase ? merge_ar_valid : fetch_ar_valid;
  assign o_axi_araddr  = merge_phase ? merge_ar_addr : fetch_ar_addr;
  assign o_axi_arlen   = merge_phase ? merge_ar_len : fetch_ar_len;
  assign rd_error      = fetch_rd_error || merge_rd_error;

  // RING WRITER
  logic                   ring_idle;
  logic                   rec_visible;
  logic                   drop_full;
  logic                   ring_wr_error;
  logic  [          31:0] ring_drop_count;
  logic                   ring_drop_valid;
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

  skr_ring_writer #(
      .DESC_EN(DESC_EN)
  ) u_ring_writer (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_slot_req        (slot_req),
      .o_slot_grant      (slot_grant),
      .i_rec_valid       (copy_valid),
      .o_rec_take        (copy_take),
      .i_beat_valid      (beat_valid),
      .o_beat_ready      (beat_ready),
      .i_beat_data       (beat_data),
      .i_ring_base       (cfg.ring_base),
      .i_ring_size       (cfg.ring_size),
      .i_ring_clear      (ring_clear),
      .i_rd_index        (rd_index),
      .i_stop            (stop),
      .i_stop_rewind     (stop_rewind),
      .o_wr_index        (wr_index),
      .o_issued_index    (unused_issued_index),
      .o_idle            (ring_idle),
      .o_visible         (rec_visible),
      .o_drop_full       (drop_full),
      .o_wr_error        (ring_wr_error),
      .o_drop_error_count(ring_drop_count),
      .o_drop_error_valid(ring_drop_valid),
      .o_aw_valid        (ring_aw_valid),
      .i_aw_ready        (ring_aw_ready),
      .o_aw_addr         (ring_aw_addr),
      .o_aw_len          (ring_aw_len),
      .o_w_valid         (ring_w_valid),
      .i_w_ready         (ring_w_ready),
      .o_w_data          (ring_w_data),
      .o_w_strb          (ring_w_strb),
      .o_w_last          (ring_w_last),
      .i_b_valid         (rec_b_valid && merge_phase),
      .i_b_error         (rec_b_error)
  );

  // RECORD WRITE PORT
  // Staging writes and ring writes never overlap in time either, because the merge
  // phase begins after every staging response and the next staging phase after
  // every ring response. They share the arbiter's record port, chosen by the phase.
  logic                   rec_aw_valid;
  logic                   rec_aw_ready;
  addr_t                  rec_aw_addr;
  logic  [ AXI_LEN_W-1:0] rec_aw_len;
  logic                   rec_w_valid;
  logic                   rec_w_ready;
  logic  [AXI_DATA_W-1:0] rec_w_data;
  logic  [AXI_STRB_W-1:0] rec_w_strb;
  logic                   rec_w_last;

  assign rec_aw_valid   = merge_phase ? ring_aw_valid : stage_aw_valid;
  assign rec_aw_addr    = merge_phase ? ring_aw_addr : stage_aw_addr;
  assign rec_aw_len     = merge_phase ? ring_aw_len : stage_aw_len;
  assign rec_w_valid    = merge_phase ? ring_w_valid : stage_w_valid;
  assign rec_w_data     = merge_phase ? ring_w_data : stage_w_data;
  assign rec_w_strb     = merge_phase ? ring_w_strb : stage_w_strb;
  assign rec_w_last     = merge_phase ? ring_w_last : stage_w_last;
  assign ring_aw_ready  = merge_phase && rec_aw_ready;
  assign stage_aw_ready = !merge_phase && rec_aw_ready;
  assign ring_w_ready   = merge_phase && rec_w_ready;
  assign stage_w_ready  = !merge_phase && rec_w_ready;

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
      .i_ring_aw_valid(rec_aw_valid),
      .o_ring_aw_ready(rec_aw_ready),
      .i_ring_aw_addr (rec_aw_addr),
      .i_ring_aw_len  (rec_aw_len),
      .i_ring_w_valid (rec_w_valid),
      .o_ring_w_ready (rec_w_ready),
      .i_ring_w_data  (rec_w_data),
      .i_ring_w_strb  (rec_w_strb),
      .i_ring_w_last  (rec_w_last),
      .o_ring_b_valid (rec_b_valid),
      .o_ring_b_error (rec_b_error),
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

  assign wr_error = ring_wr_error || base_wr_error || stage_wr_error;

  assign o_axi_awid = AXI_WRITE_ID;
  assign o_axi_awsize = AXI_SIZE_16B;
  assign o_axi_awburst = AXI_BURST_INCR;
  assign o_axi_awlock = 1'b0;
  assign o_axi_awcache = AXI_CACHE_MODIFIABLE;
  assign o_axi_awprot = '0;
  assign o_axi_awqos = '0;

  // PASS END
  assign bus_idle = fetch_idle && base_idle && ring_idle && merge_idle;
  assign front_idle = filter_idle && detect_idle && !cand_valid && kp_idle;

  // KEYPOINTS LEFT AT A STOP
  logic                  accepted;
  logic [KP_COUNT_W-1:0] drop_kp_stop;

  assign accepted = refined && refine_outcome == REFINE_ACCEPTED;

  skr_kp_count #(
      .COUNT_W(KP_COUNT_W)
  ) u_kp_count (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_flush        (flush),
      .i_accepted     (accepted),
      .i_oriented     (oriented),
      .i_drop_tile_cap(drop_tile_cap),
      .i_drop_budget  (drop_budget),
      .i_drop_no_peak (drop_no_peak),
      .o_stop_drops   (drop_kp_stop)
  );

  // COUNTER EVENTS
  // Records lost to a stop come from the merge (never picked) and from the ring
  // writer (slots never made visible), both in the clock after the rewind.
  logic [31:0] drop_error;

  assign drop_error = (merge_drop_valid ? merge_drop_count : '0) +
      (ring_drop_valid ? ring_drop_count : '0);

  always_comb begin
    count_inc = '0;
    count_inc[counter_slot(REG_CNT_CANDIDATES)] = 32'(cand_pulse);
    count_inc[counter_slot(REG_CNT_ACCEPTED)] = 32'(accepted);
    count_inc[counter_slot(REG_CNT_REJ_CONTRAST)] =
        32'(refined && refine_outcome == REFINE_CONTRAST);
    count_inc[counter_slot(REG_CNT_REJ_EDGE)] = 32'(refined && refine_outcome == REFINE_EDGE);
    count_inc[counter_slot(REG_CNT_REJ_SINGULAR)] =
        32'(refined && refine_outcome == REFINE_SINGULAR);
    count_inc[counter_slot(REG_CNT_REJ_UNSTABLE)] =
        32'(refined && refine_outcome == REFINE_UNSTABLE);
    count_inc[counter_slot(REG_CNT_DROP_TILE_CAP)] = 32'(drop_tile_cap);
    count_inc[counter_slot(REG_CNT_DROP_BUDGET)] = 32'(drop_budget);
    count_inc[counter_slot(REG_CNT_DROP_NO_PEAK)] = 32'(drop_no_peak);
    count_inc[counter_slot(REG_CNT_ORIENTED)] = 32'(oriented);
    count_inc[counter_slot(REG_CNT_DROP_KP_STOP)] = 32'(drop_kp_stop);
    count_inc[counter_slot(REG_CNT_DROP_RING_FULL)] = 32'(drop_full);
    count_inc[counter_slot(REG_CNT_DROP_ERROR)] = drop_error;
    count_inc[counter_slot(REG_CNT_RECORD_JOBS)] = 32'(record_job);
    count_inc[counter_slot(REG_CNT_DROP_STAGE)] = drop_stage;
    count_inc[counter_slot(REG_CNT_MERGE_CYCLES)] = 32'(merge);
    count_inc[counter_slot(REG_CNT_RECORDS)] = 32'(rec_visible);
    count_inc[counter_slot(REG_CNT_CYCLES)] = 32'(busy);
    count_inc[counter_slot(REG_CNT_FRONT_PAIRS)] = 32'(pair_taken);
    count_inc[counter_slot(REG_CNT_FRONT_CYCLES)] = front_cycles_inc;
    count_inc[counter_slot(REG_CNT_KP_CYCLES)] = 32'(kp_busy);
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
      i_rst_n && o_axi_arvalid && !i_axi_arready |=> o_axi_arvalid && ar_payload == $past(
      ar_payload
  ))
  else $error("skr_sift: AR changed before it was accepted");

  a_aw_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_rst_n && o_axi_awvalid && !i_axi_awready |=> o_axi_awvalid && aw_payload == $past(
      aw_payload
  ))
  else $error("skr_sift: AW changed before it was accepted");

  a_w_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_rst_n && o_axi_wvalid && !i_axi_wready |=> o_axi_wvalid && w_payload == $past(
      w_payload
  ))
  else $error("skr_sift: W changed before it was accepted");

  // Record events of the frame, for the counter identity at its end.
  longint unsigned frame_jobs;
  longint unsigned frame_records;
  longint unsigned frame_ring_full;
  longint unsigned frame_stage;
  longint unsigned frame_error;
  logic            done_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || frame_begin) begin
      frame_jobs      <= '0;
      frame_records   <= '0;
      frame_ring_full <= '0;
      frame_stage     <= '0;
      frame_error     <= '0;
    end else begin
      frame_jobs      <= frame_jobs + 64'(record_job);
      frame_records   <= frame_records + 64'(rec_visible);
      frame_ring_full <= frame_ring_full + 64'(drop_full);
      frame_stage     <= frame_stage + 64'(drop_stage);
      frame_error     <= frame_error + 64'(drop_error);
    end
    done_r <= i_rst_n && done;
  end

  a_record_identity :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      done_r |-> frame_jobs == frame_records + frame_ring_full + frame_stage + frame_error)
  else
    $error(
        "skr_sift: %0d record jobs, but %0d records, %0d ring full, %0d staging and %0d error drops",
        frame_jobs,
        frame_records,
        frame_ring_full,
        frame_stage,
        frame_error
    );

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

  // Keypoint events of the frame. Every accepted keypoint leaves once, when it
  // is oriented, dropped or left inside at a stop.
  longint unsigned frame_accepted;
  longint unsigned frame_left;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || frame_begin) begin
      frame_accepted <= '0;
      frame_left     <= '0;
    end else begin
      frame_accepted <= frame_accepted + 64'(accepted);
      frame_left <= frame_left + 64'(oriented) + 64'(drop_tile_cap) + 64'(drop_budget) +
          64'(drop_no_peak) + 64'(drop_kp_stop);
    end
  end

  a_keypoints_counted :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) done_r |-> frame_accepted == frame_left)
  else $error("skr_sift: %0d keypoints accepted, %0d left", frame_accepted, frame_left);
`endif

endmodule
