// Control outputs from an unknown start, through reset and after its release.
module tb_skr_xreset;
  import skr_pkg::*;

  parameter int RESET_CLOCKS = 8;  // clocks with i_rst_n low
  parameter int RUN_CLOCKS = 256;  // clocks checked after the release

  localparam int NUM_CONTROLS = 8;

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
  skr_sift u_dut (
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

  // CHECKS
  string names[NUM_CONTROLS] = '{
      "o_axi_arvalid",
      "o_axi_rready",
      "o_axi_awvalid",
      "o_axi_wvalid",
      "o_axi_bready",
      "o_pready",
      "o_pslverr",
      "o_irq"
  };
  logic [NUM_CONTROLS-1:0] controls;
  int checks = 0;
  int failures = 0;
  int unknowns[NUM_CONTROLS];

  assign controls = {irq, pslverr, pready, bready, wvalid, awvalid, rready, arvalid};

  // An expected value of x asks only for a known output.
  task automatic check_controls(logic [NUM_CONTROLS-1:0] expected, string when);
    foreach (names[index]) begin
      logic value = controls[index];
      checks++;
      if (value === 1'bx || value === 1'bz) begin
        unknowns[index]++;
        failures++;
        if (unknowns[index] <= 4) $error("%0s is %b %0s", names[index], value, when);
      end else if (expected[index] !== 1'bx && value !== expected[index]) begin
        failures++;
        $error("%0s is %b %0s, expected %b", names[index], value, when, expected[index]);
      end
    end
  endtask

  // SEQUENCE
  // Inputs change and outputs are checked at the falling edge, half a clock
  // away from the design's own edge.
  initial begin
    $display("xreset: reset held %0d clocks, outputs checked %0d clocks after", RESET_CLOCKS,
             RUN_CLOCKS);

    // reset held, checked from the first edge on
    for (int clock = 1; clock <= RESET_CLOCKS; clock++) begin
      @(negedge clk);
      check_controls(8'b0x00_0000, $sformatf("in reset clock %0d", clock));
    end

    // release, with the setup phase of an ID read in the first clock
    rst_n = 1;
    psel  = 1;
    for (int clock = 1; clock <= RUN_CLOCKS; clock++) begin
      @(negedge clk);
      check_controls(8'b0x11_0010, $sformatf("%0d clocks after reset", clock));
      if (clock == 1) begin
        penable = 1;
        #4;
        checks++;
        if (pready !== 1'b1 || prdata !== ID_VALUE || pslverr !== 1'b0) begin
          failures++;
          $error("ID read in the second clock after reset: PREADY %b, PRDATA %h, PSLVERR %b",
                 pready, prdata, pslverr);
        end
      end else begin
        psel    = 0;
        penable = 0;
      end
    end

    foreach (names[index]) begin
      if (unknowns[index] != 0) begin
        $display("xreset: %0s unknown on %0d clocks", names[index], unknowns[index]);
      end
    end
    $display("xreset: %0d checks, %0d failed", checks, failures);
    if (failures != 0 || checks == 0) begin
      $display("TEST FAILED: xreset");
      $fatal(1, "xreset failed");
    end
    $display("TEST PASSED: xreset");
    $finish;
  end

endmodule
