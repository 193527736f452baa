  // CHECKS
  localparam int NUM_CONTROLS = 8;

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

