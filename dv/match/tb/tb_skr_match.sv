module tb_skr_match;
  import skr_pkg::AXI_ID_W;
  import skr_pkg::AXI_DATA_W;
  import skr_pkg::AXI_STRB_W;
  import skr_pkg::APB_ADDR_W;
  import skr_pkg::addr_t;
  import skr_match_pkg::*;
  import skr_tb_base_pkg::*;
  import skr_match_tb_pkg::*;

  parameter int NUM_PE = 64;
  parameter int NUM_SLOTS = 8;

  // CLOCK AND RESET
  logic   clk = 0;
  logic   rst_n = 0;
  longint cycle = 0;

  always #5 clk = ~clk;

  // APB
  logic                  psel = 0;
  logic                  penable = 0;
  logic                  pwrite = 0;
  logic [APB_ADDR_W-1:0] paddr = 0;
  logic [          31:0] pwdata = 0;
  logic [           3:0] pstrb = 0;
  logic [           2:0] pprot = 0;
  logic [          31:0] prdata;
  logic                  pready;
  logic                  pslverr;

  // AXI
  logic arvalid, arready, arlock, rvalid, rready, rlast;
  logic [AXI_ID_W-1:0] arid, rid, awid, bid;
  addr_t araddr, awaddr;
  logic [7:0] arlen, awlen;
  logic [2:0] arsize, arprot, awsize, awprot;
  logic [1:0] arburst, rresp, awburst, bresp;
  logic [3:0] arcache, arqos, awcache, awqos;
  logic [AXI_DATA_W-1:0] rdata, wdata;
  logic awvalid, awready, awlock, wvalid, wready, wlast, bvalid, bready;
  logic   [AXI_STRB_W-1:0] wstrb;
  logic                    irq;
  longint                  irq_rise = -1;  // the edge that first sampled o_irq high
  bit                      irq_high = 0;

  // The edge count and the interrupt's rise are kept in one process, so
  // they agree at every edge.
  always @(posedge clk) begin
    cycle++;
    skr_tb_log::cycle = cycle;
    if (irq === 1'b1 && !irq_high) irq_rise = cycle;
    irq_high = irq === 1'b1;
  end

  // MATCHER
  skr_match #(
      .NUM_PE   (NUM_PE),
      .NUM_SLOTS(NUM_SLOTS)
  ) u_dut (
      .i_clk        (clk),
      .i_rst_n      (rst_n),
      .i_psel       (psel),
      .i_penable    (penable),
      .i_pwrite     (pwrite),
      .i_paddr      (paddr),
      .i_pwdata     (pwdata),
      .i_pstrb      (pstrb),
      .i_pprot      (pprot),
      .o_prdata     (prdata),
      .o_pready     (pready),
      .o_pslverr    (pslverr),
      .o_axi_arvalid(arvalid),
      .i_axi_arready(arready),
      .o_axi_arid   (arid),
      .o_axi_araddr (araddr),
      .o_axi_arlen  (arlen),
      .o_axi_arsize (arsize),
      .o_axi_arburst(arburst),
      .o_axi_arlock (arlock),
      .o_axi_arcache(arcache),
      .o_axi_arprot (arprot),
      .o_axi_arqos  (arqos),
      .i_axi_rvalid (rvalid),
      .o_axi_rready (rready),
      .i_axi_rid    (rid),
      .i_axi_rdata  (rdata),
      .i_axi_rresp  (rresp),
      .i_axi_rlast  (rlast),
      .o_axi_awvalid(awvalid),
      .i_axi_awready(awready),
      .o_axi_awid   (awid),
      .o_axi_awaddr (awaddr),
      .o_axi_awlen  (awlen),
      .o_axi_awsize (awsize),
      .o_axi_awburst(awburst),
      .o_axi_awlock (awlock),
      .o_axi_awcache(awcache),
      .o_axi_awprot (awprot),
      .o_axi_awqos  (awqos),
      .o_axi_wvalid (wvalid),
      .i_axi_wready (wready),
      .o_axi_wdata  (wdata),
      .o_axi_wstrb  (wstrb),
      .o_axi_wlast  (wlast),
      .i_axi_bvalid (bvalid),
      .o_axi_bready (bready),
      .i_axi_bid    (bid),
      .i_axi_bresp  (bresp),
      .o_irq        (irq)
  );

  // MEMORY AND CHECKER
  `include "skr_tb_axi_mem_inst.svh"

  skr_match_tb_axi_check u_check (
      .i_clk    (clk),
      .i_rst_n  (rst_n),
      .i_arvalid(arvalid),
      .i_arready(arready),
      .i_arid   (arid),
      .i_araddr (araddr),
      .i_arlen  (arlen),
      .i_arsize (arsize),
      .i_arburst(arburst),
      .i_arlock (arlock),
      .i_arcache(arcache),
      .i_arprot (arprot),
      .i_arqos  (arqos),
      .i_rvalid (rvalid),
      .i_rready (rready),
      .i_rlast  (rlast),
      .i_awvalid(awvalid),
      .i_awready(awready),
      .i_awid   (awid),
      .i_awaddr (awaddr),
      .i_awlen  (awlen),
      .i_awsize (awsize),
      .i_awburst(awburst),
      .i_awlock (awlock),
      .i_awcache(awcache),
      .i_awprot (awprot),
      .i_awqos  (awqos),
      .i_wvalid (wvalid),
      .i_wready (wready),
      .i_wdata  (wdata),
      .i_wstrb  (wstrb),
      .i_wlast  (wlast),
      .i_bvalid (bvalid),
      .i_bready (bready),
      .i_pready (pready),
      .i_irq    (irq)
  );

  `include "skr_match_tb_tests.svh"

endmodule
