// Parameter shell that puts the synthesized netlist in place of skr_match.
// Its parameters and ports must mirror those of rtl/match/skr_match.sv, because
// the testbenches instantiate this shell as they do the RTL.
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

  // The netlist is synthesized at 64 x 8, so any other build is refused.
  initial begin
    if (NUM_PE != 64 || NUM_SLOTS != 8) begin
      $fatal(1, "the netlist is built with NUM_PE=64 NUM_SLOTS=8, not NUM_PE=%0d NUM_SLOTS=%0d",
             NUM_PE, NUM_SLOTS);
    end
  end

  skr_match_netlist u_netlist (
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
      .o_axi_arvalid(o_axi_arvalid),
      .i_axi_arready(i_axi_arready),
      .o_axi_arid   (o_axi_arid),
      .o_axi_araddr (o_axi_araddr),
      .o_axi_arlen  (o_axi_arlen),
      .o_axi_arsize (o_axi_arsize),
      .o_axi_arburst(o_axi_arburst),
      .o_axi_arlock (o_axi_arlock),
      .o_axi_arcache(o_axi_arcache),
      .o_axi_arprot (o_axi_arprot),
      .o_axi_arqos  (o_axi_arqos),
      .i_axi_rvalid (i_axi_rvalid),
      .o_axi_rready (o_axi_rready),
      .i_axi_rid    (i_axi_rid),
      .i_axi_rdata  (i_axi_rdata),
      .i_axi_rresp  (i_axi_rresp),
      .i_axi_rlast  (i_axi_rlast),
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
      .i_axi_bresp  (i_axi_bresp),
      .o_irq        (o_irq)
  );

endmodule
