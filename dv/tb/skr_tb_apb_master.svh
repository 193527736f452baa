// RESULTS
string test_name = "none";

function automatic void check(bit ok, string what);
  skr_tb_log::check(ok, what);
endfunction

function automatic void check_equal(longint seen, longint expected, string what);
  skr_tb_log::check_equal(seen, expected, what);
endfunction

task automatic finish_run();
  int unsigned failed = skr_tb_log::failed + u_check.errors;
  $display("%0s: %0d checks passed, %0d failed (%0d from the AXI checker)", test_name,
           skr_tb_log::passed, failed, u_check.errors);
  if (failed != 0 || skr_tb_log::passed == 0) begin
    $display("TEST FAILED: %0s", test_name);
    $fatal(1, "%0s failed", test_name);
  end
  $display("TEST PASSED: %0s", test_name);
  $finish;
endtask

// WATCHDOG
longint watchdog_limit = 5_000_000;

always @(posedge clk)
  if (cycle == watchdog_limit) begin
    check(0, $sformatf("watchdog: no end after %0d clocks", watchdog_limit));
    finish_run();
  end

// APB MASTER
// One process owns the APB and reset pins and serves requests in order, so
// the host and the test sequence share the bus.
int unsigned apb_rand = 1;

initial begin
  bit back_to_back = 0;  // the request at the head goes out right behind the last
  forever begin
    apb_request_t request;
    int waits;
    int unsigned ticket;
    wait (skr_tb_apb::queue.size() > 0);
    request = skr_tb_apb::queue.pop_front();
    ticket  = skr_tb_apb::served;
    waits   = 0;

    if (back_to_back) begin
      // setup phase in the clock after the last access phase
    end else if (request.kind == APB_RESET || request.kind == APB_RESET_ACCESS) begin
      @(posedge clk);
      rst_n <= 0;
      repeat (request.clocks) @(posedge clk);
      rst_n <= 1;
    end else if (request.kind == APB_TIMED) begin
      // Falling edges see a settled cycle count. The setup phase goes out
      // after the rising edge two before the target.
      @(negedge clk);
      if (cycle > request.clocks - 3)
        check(0, $sformatf(
              "APB access at 0x%03h asked for edge %0d at cycle %0d",
              request.addr,
              request.clocks,
              cycle
              ));
      while (cycle < request.clocks - 3) @(negedge clk);
      @(posedge clk);
    end else begin
      @(posedge clk);
    end

    if (request.kind != APB_RESET) begin
      psel <= 1;
      penable <= 0;
      pwrite <= request.write;
      paddr <= request.addr;
      pwdata <= request.write ? request.data : 32'(xorshift(apb_rand));
      pstrb <= request.write ? request.strobes : 4'h0;
      pprot <= 3'(xorshift(apb_rand));
      @(posedge clk);
      penable <= 1;
      @(posedge clk);
      skr_tb_apb::ready_first[ticket] = pready === 1'b1;
      while (pready !== 1'b1 && waits < 16) begin
        waits++;
        @(posedge clk);
      end
      if (request.kind != APB_RESET_ACCESS)
        check(waits == 0, $sformatf("APB access at 0x%03h took %0d wait states", request.addr, waits
              ));
      skr_tb_apb::read_data[ticket] = prdata;
      skr_tb_apb::error[ticket] = pslverr;

      // A timed request for two edges later keeps PSEL high. It must be
      // queued already, because a request posted in this time step may
      // reach this process only after the edge.
      back_to_back = request.kind == APB_TIMED && waits == 0 && skr_tb_apb::queue.size() > 0 &&
          skr_tb_apb::queue[0].kind == APB_TIMED && skr_tb_apb::queue[0].clocks == request.clocks + 2;
      if (!back_to_back) begin
        psel <= 0;
        penable <= 0;
      end
    end
    skr_tb_apb::served++;
  end
end

task automatic apb_request(input apb_kind_e kind, input bit write, input logic [11:0] addr,
                           input logic [31:0] data, input logic [3:0] strobes, input int clocks,
                           output logic [31:0] read_data, output bit error, output bit ready_first);
  skr_tb_apb::request(kind, write, addr, data, strobes, clocks, read_data, error, ready_first);
endtask

task automatic apb_write(input logic [11:0] addr, input logic [31:0] data,
                         input logic [3:0] strobes = 4'hF, input bit expect_error = 0);
  skr_tb_apb::write(addr, data, strobes, expect_error);
endtask

task automatic apb_read(input logic [11:0] addr, output logic [31:0] data,
                        input bit expect_error = 0);
  skr_tb_apb::read(addr, data, expect_error);
endtask

task automatic reg_read(input logic [11:0] addr, output logic [31:0] data);
  skr_tb_apb::read(addr, data, 0);
endtask

task automatic expect_reg(input logic [11:0] addr, input logic [31:0] expected,
                          input logic [31:0] mask = '1, input string what = "");
  skr_tb_apb::expect_value(addr, expected, mask, what);
endtask
