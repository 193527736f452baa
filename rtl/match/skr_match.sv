// Descriptor matcher top: two nearest map entries and a ratio test for every query of a job.
module skr_match
  import skr_match_pkg::*;
#(
    parameter int unsigned NUM_PE    = 64,
    parameter int unsigned NUM_SLOTS = 8
) (
    input  logic                           i_clk,
    input  logic                           i_rst_n,
    // APB4
    input  logic                           i_psel,
    input  logic                           i_penable,
    input  logic                           i_pwrite,
    input  logic  [        APB_ADDR_W-1:0] i_paddr,
    input  logic  [                  31:0] i_pwdata,
    input  logic  [                   3:0] i_pstrb,
    input  logic  [                   2:0] i_pprot,
    output logic  [                  31:0] o_prdata,
    output logic                           o_pready,
    output logic                           o_pslverr,
    // AXI4 read address
    output logic                           o_axi_arvalid,
    input  logic                           i_axi_arready,
    output logic  [          AXI_ID_W-1:0] o_axi_arid,
    output addr_t                          o_axi_araddr,
    output logic  [skr_pkg::AXI_LEN_W-1:0] o_axi_arlen,
    output logic  [                   2:0] o_axi_arsize,
    output logic  [                   1:0] o_axi_arburst,
    output logic                           o_axi_arlock,
    output logic  [                   3:0] o_axi_arcache,
    output logic  [                   2:0] o_axi_arprot,
    output logic  [                   3:0] o_axi_arqos,
    // AXI4 read data
    input  logic                           i_axi_rvalid,
    output logic                           o_axi_rready,
    input  logic  [          AXI_ID_W-1:0] i_axi_rid,
    input  logic  [        AXI_DATA_W-1:0] i_axi_rdata,
    input  logic  [                   1:0] i_axi_rresp,
    input  logic                           i_axi_rlast,
    // AXI4 write address
    output logic                           o_axi_awvalid,
    input  logic                           i_axi_awready,
    output logic  [          AXI_ID_W-1:0] o_axi_awid,
    output addr_t                          o_axi_awaddr,
    output logic  [skr_pkg::AXI_LEN_W-1:0] o_axi_awlen,
    output logic  [                   2:0] o_axi_awsize,
    output logic  [                   1:0] o_axi_awburst,
    output logic                           o_axi_awlock,
    output logic  [                   3:0] o_axi_awcache,
    output logic  [                   2:0] o_axi_awprot,
    output logic  [                   3:0] o_axi_awqos,
    // AXI4 write data
    output logic                           o_axi_wvalid,
    input  logic                           i_axi_wready,
    output logic  [        AXI_DATA_W-1:0] o_axi_wdata,
    output logic  [        AXI_STRB_W-1:0] o_axi_wstrb,
    output logic                           o_axi_wlast,
    // AXI4 write response
    input  logic                           i_axi_bvalid,
    output logic                           o_axi_bready,
    input  logic  [          AXI_ID_W-1:0] i_axi_bid,
    input  logic  [                   1:0] i_axi_bresp,
    // Interrupt
    output logic                           o_irq
);

  // CONTROL
  job_t              job;
  logic              job_start;
  logic              stop;
  logic              job_done;
  outcome_e          job_outcome;
  logic              flush;
  logic              load_start;
  pass_t             load_pass;
  logic              load_done;
  logic              sweep_start;
  pass_index_t       sweep_pass;
  logic              sweep_issued;
  logic              run_start;
  pass_t             run_pass;
  logic              run_done;
  logic              drain_taken;
  logic              rd_error;
  pass_index_t       rd_error_pass;
  logic              wr_error;
  logic              rd_idle;
  logic              out_idle;
  logic              rd_stop;
  logic              map_halt;
  logic              out_stop;

  // COUNTER EVENTS
  logic              err_read;
  logic              err_write;
  logic        [4:0] cnt_results;
  logic        [4:0] cnt_passed;
  logic              cnt_pass;
  logic              cnt_run;
  logic              cnt_beat;

  // DATAPATH
  logic              qbeat_valid;
  beat_t             qbeat_data;
  logic              mbeat_valid;
  beat_t             mbeat_data;
  logic              map_pop;
  store_wr_t         store_wr;
  bcast_t            bcast;
  logic              drain_valid;
  drain_t            drain;
  logic              drain_ready;

  // REGISTER FILE AND START CHECKS
  skr_match_regs #(
      .NUM_PE   (NUM_PE),
      .NUM_SLOTS(NUM_SLOTS)
  ) u_regs (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_psel       (i_psel),
      .i_penable    (i_penable),
      .i_pwrite     (i_pwrite),
      .i_paddr      (i_paddr),
      .i_pwdata     (i_pwdata),
      .i_pstrb      (i_pstrb),
      .i_pprot      (i_pprot),
      .o_prdata     (o_prdata),
      .o_pready     (o_pready),
      .o_pslverr    (o_pslverr),
      .o_irq        (o_irq),
      .o_job        (job),
      .o_job_start  (job_start),
      .o_stop       (stop),
      .i_job_done   (job_done),
      .i_job_outcome(job_outcome),
      .i_err_read   (err_read),
      .i_err_write  (err_write),
      .i_cnt_results(cnt_results),
      .i_cnt_passed (cnt_passed),
      .i_cnt_pass   (cnt_pass),
      .i_cnt_run    (cnt_run),
      .i_cnt_beat   (cnt_beat)
  );

  // SEQUENCER
  skr_match_seq #(
      .NUM_PE   (NUM_PE),
      .NUM_SLOTS(NUM_SLOTS)
  ) u_seq (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_job          (job),
      .i_job_start    (job_start),
      .i_stop         (stop),
      .o_job_done     (job_done),
      .o_job_outcome  (job_outcome),
      .o_flush        (flush),
      .o_load_start   (load_start),
      .o_load_pass    (load_pass),
      .i_load_done    (load_done),
      .o_sweep_start  (sweep_start),
      .o_sweep_pass   (sweep_pass),
      .i_sweep_issued (sweep_issued),
      .o_run_start    (run_start),
      .o_run_pass     (run_pass),
      .i_run_done     (run_done),
      .i_drain_taken  (drain_taken),
      .i_cnt_pass     (cnt_pass),
      .i_rd_error     (rd_error),
      .i_rd_error_pass(rd_error_pass),
      .i_wr_error     (wr_error),
      .i_rd_idle      (rd_idle),
      .i_out_idle     (out_idle),
      .o_rd_stop      (rd_stop),
      .o_map_halt     (map_halt),
      .o_out_stop     (out_stop)
  );

  // READ ENGINE
  skr_match_rd u_rd (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_job          (job),
      .i_flush        (flush),
      .i_load_start   (load_start),
      .i_load_pass    (load_pass),
      .i_sweep_start  (sweep_start),
      .i_sweep_pass   (sweep_pass),
      .o_sweep_issued (sweep_issued),
      .o_qbeat_valid  (qbeat_valid),
      .o_qbeat_data   (qbeat_data),
      .o_mbeat_valid  (mbeat_valid),
      .o_mbeat_data   (mbeat_data),
      .i_map_pop      (map_pop),
      .i_rd_stop      (rd_stop),
      .o_rd_error     (rd_error),
      .o_rd_error_pass(rd_error_pass),
      .o_err_read     (err_read),
      .o_rd_idle      (rd_idle),
      .o_axi_arvalid  (o_axi_arvalid),
      .i_axi_arready  (i_axi_arready),
      .o_axi_arid     (o_axi_arid),
      .o_axi_araddr   (o_axi_araddr),
      .o_axi_arlen    (o_axi_arlen),
      .o_axi_arsize   (o_axi_arsize),
      .o_axi_arburst  (o_axi_arburst),
      .o_axi_arlock   (o_axi_arlock),
      .o_axi_arcache  (o_axi_arcache),
      .o_axi_arprot   (o_axi_arprot),
      .o_axi_arqos    (o_axi_arqos),
      .i_axi_rvalid   (i_axi_rvalid),
      .o_axi_rready   (o_axi_rready),
      .i_axi_rid      (i_axi_rid),
      .i_axi_rdata    (i_axi_rdata),
      .i_axi_rresp    (i_axi_rresp),
      .i_axi_rlast    (i_axi_rlast)
  );

  // QUERY LOADER
  skr_match_qload #(
      .NUM_PE   (NUM_PE),
      .NUM_SLOTS(NUM_SLOTS)
  ) u_qload (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_flush      (flush),
      .i_load_start (load_start),
      .i_load_pass  (load_pass),
      .i_qbeat_valid(qbeat_valid),
      .i_qbeat_data (qbeat_data),
      .o_store_wr   (store_wr),
      .o_load_done  (load_done)
  );

  // MAP BUFFER AND SCHEDULE
  skr_match_map u_map (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_job        (job),
      .i_flush      (flush),
      .i_mbeat_valid(mbeat_valid),
      .i_mbeat_data (mbeat_data),
      .o_map_pop    (map_pop),
      .i_run_start  (run_start),
      .i_run_pass   (run_pass),
      .i_map_halt   (map_halt),
      .o_run_done   (run_done),
      .o_bcast      (bcast),
      .o_cnt_run    (cnt_run),
      .o_cnt_beat   (cnt_beat)
  );

  // PE ARRAY
  skr_match_array #(
      .NUM_PE   (NUM_PE),
      .NUM_SLOTS(NUM_SLOTS)
  ) u_array (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_flush      (flush),
      .i_bcast      (bcast),
      .i_store_wr   (store_wr),
      .o_drain_valid(drain_valid),
      .o_drain      (drain),
      .i_drain_ready(drain_ready),
      .o_drain_taken(drain_taken)
  );

  // RESULTS OUT
  skr_match_out u_out (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_job        (job),
      .i_flush      (flush),
      .i_drain_valid(drain_valid),
      .i_drain      (drain),
      .o_drain_ready(drain_ready),
      .i_out_stop   (out_stop),
      .o_wr_error   (wr_error),
      .o_err_write  (err_write),
      .o_cnt_results(cnt_results),
      .o_cnt_passed (cnt_passed),
      .o_cnt_pass   (cnt_pass),
      .o_out_idle   (out_idle),
      .o_axi_awvalid(o_axi_awvalid),
      .i_axi_awready(i_axi_awready),
      .o_axi_awid   (o_axi_awid),
      .o_axi_awaddr (o_axi_awaddr),
      .o_axi_awlen  (o_axi_awlen),
      .o_axi_awsize (o_axi_awsize),
      .o_axi_awburst(o_axi_awburst),
      .o_axi_awlock (o_axi_awlock),
      .o_axi_awcache(o_axi_awcache),
      .o_axi_awprot (o_axi_awprot),
      .o_axi_awqos  (o_axi_awqos),
      .o_axi_wvalid (o_axi_wvalid),
      .i_axi_wready (i_axi_wready),
      .o_axi_wdata  (o_axi_wdata),
      .o_axi_wstrb  (o_axi_wstrb),
      .o_axi_wlast  (o_axi_wlast),
      .i_axi_bvalid (i_axi_bvalid),
      .o_axi_bready (o_axi_bready),
      .i_axi_bid    (i_axi_bid),
      .i_axi_bresp  (i_axi_bresp)
  );

endmodule
