  localparam int ROW_COUNT_W = 16;
  localparam int REACH = 34;
  localparam int MAX_REPORTS = 20;

  typedef logic [ROW_COUNT_W-1:0] row_count_t;

  // SCORE
  int passed = 0;
  int failed = 0;
  int case_id = 0;
  bit check_after_flush = 0;  // set by the monitor in the clock of a flush

  assign o_passed = passed;
  assign o_failed = failed;

  function automatic void fail(string message);
    failed++;
    if (failed <= MAX_REPORTS) $error("%s: %s", BENCH, message);
  endfunction

  // The first clock after a flush must find the unit in its reset state.
  function automatic void check_flushed(bit off_reset);
    if (!check_after_flush) return;
    check_after_flush = 0;
    if (off_reset) fail($sformatf("case %0d: not back to the reset state after the flush", case_id));
    else passed++;
  endfunction

  // RESET
  task automatic wait_reset();
    wait (i_rst_n === 1'b1);
    @(negedge i_clk);
  endtask
