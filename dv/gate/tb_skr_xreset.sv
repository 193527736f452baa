// Control outputs from an unknown start, through reset and after its release.
module tb_skr_xreset;

  // The block under test is the engine, or the matcher where SKR_XRESET_MATCH
  // is defined. Both have the same ports.
`ifdef SKR_XRESET_MATCH
  import skr_pkg::AXI_ID_W;
  import skr_pkg::AXI_LEN_W;
  import skr_pkg::AXI_DATA_W;
  import skr_pkg::AXI_STRB_W;
  import skr_pkg::APB_ADDR_W;
  import skr_match_pkg::addr_t;
  import skr_match_pkg::REG_ID;
  import skr_match_pkg::ID_VALUE;
  `define SKR_XRESET_DUT skr_match
`else
  import skr_pkg::*;
  `define SKR_XRESET_DUT skr_sift
`endif

  parameter int RESET_CLOCKS = 8;  // clocks with i_rst_n low
  parameter int RUN_CLOCKS = 256;  // clocks checked after the release

  // CLOCK AND RESET
  logic clk = 0;
  logic rst_n = 0;

  always #5 clk = ~clk;

  // PORTS
  logic                  psel = 0;
  logic                  penable = 0;
  logic [APB_ADDR_W-1:0] paddr = REG_ID;
  logic [          31:0] prdata;
  logic                  pready;
  logic                  pslverr;
  logic arvalid, rready, awvalid, wvalid, wlast, bready, irq;
  logic arlock, awlock;
  logic [AXI_ID_W-1:0] arid, awid;
  addr_t araddr, awaddr;
  logic [AXI_LEN_W-1:0] arlen, awlen;
  logic [2:0] arsize, arprot, awsize, awprot;
  logic [1:0] arburst, awburst;
  logic [3:0] arcache, arqos, awcache, awqos;
  logic [AXI_DATA_W-1:0] wdata;
  logic [AXI_STRB_W-1:0] wstrb;

  // The subordinate is idle and not ready, so a valid that is held stays as it
  // starts. Every input is known.
  `SKR_XRESET_DUT u_dut (
      .i_clk        (clk),
      .i_rst_n      (rst_n),
      .i_psel       (psel),
      .i_penable    (penable),
      .i_pwrite     (1'b0),
      .i_paddr      (paddr),
      .i_pwdata     (32'h0),
      .i_pstrb      (4'h0),
      .i_pprot      (3'h0),
      .o_prdata     (prdata),
      .o_pready     (pready),
      .o_pslverr    (pslverr),
      .o_axi_arvalid(arvalid),
      .i_axi_arready(1'b0),
      .o_axi_arid   (arid),
      .o_axi_araddr (araddr),
      .o_axi_arlen  (arlen),
      .o_axi_arsize (arsize),
      .o_axi_arburst(arburst),
      .o_axi_arlock (arlock),
      .o_axi_arcache(arcache),
      .o_axi_arprot (arprot),
      .o_axi_arqos  (arqos),
      .i_axi_rvalid (1'b0),
      .o_axi_rready (rready),
      .i_axi_rid    ('0),
      .i_axi_rdata  ('0),
      .i_axi_rresp  (2'b00),
      .i_axi_rlast  (1'b0),
      .o_axi_awvalid(awvalid),
      .i_axi_awready(1'b0),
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
      .i_axi_wready (1'b0),
      .o_axi_wdata  (wdata),
      .o_axi_wstrb  (wstrb),
      .o_axi_wlast  (wlast),
      .i_axi_bvalid (1'b0),
      .o_axi_bready (bready),
      .i_axi_bid    ('0),
      .i_axi_bresp  (2'b00),
      .o_irq        (irq)
  );

  `include "skr_xreset_checks.svh"

endmodule
