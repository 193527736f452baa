// RESET WITH THE PE ARRAY BUSY
// Each run of the cut job and of the next job follows a reset and the same
// jobs as the first run of that job, so it must repeat that run's port
// events clock for clock. The memory is reseeded at a fixed clock of each
// run to give it the same traffic.
localparam int NEXT_SLOT = 0;
localparam int CUT_SLOT = 1;

typedef struct {
  longint at_edge;
  bit     write;
  longint addr;
  int     len;
} port_event_t;

port_event_t port_log[$];  // AR and AW handshakes
longint ctrl_edge = -1;  // last access phase of a CTRL write

always @(negedge clk) begin
  if (arvalid === 1'b1 && arready === 1'b1)
    port_log.push_back('{at_edge: cycle + 1, write: 0, addr: longint'(araddr), len: int'(arlen)
                       });
  if (awvalid === 1'b1 && awready === 1'b1)
    port_log.push_back('{at_edge: cycle + 1, write: 1, addr: longint'(awaddr), len: int'(awlen)
                       });
  if (psel === 1'b1 && penable === 1'b1 && pwrite === 1'b1 && paddr == REG_CTRL)
    ctrl_edge = cycle + 1;
end

match_job_t cut_job;
match_job_t next_job;

// first runs, edges counted from the START
port_event_t cut_events[$];
port_event_t next_events[$];
logic [31:0] next_counters[NUM_COUNTERS];
longint next_length = 0;

function automatic void copy_port_events(output port_event_t target[$]);
  target.delete();
  foreach (port_log[index])
  target.push_back('{at_edge: port_log[index].at_edge - start_edge, write: port_log[index].write,
                   addr: port_log[index].addr, len: port_log[index].len});
endfunction

// Events of this run before an edge, both counted from the START, against
// the first run. Only the first difference is reported.
function automatic void compare_port_events(input port_event_t first[$], input longint cut_edge,
                                            input string what);
  port_event_t kept[$];
  port_event_t expected[$];
  foreach (port_log[index])
  if (port_log[index].at_edge - start_edge < cut_edge)
    kept.push_back('{at_edge: port_log[index].at_edge - start_edge, write: port_log[index].write,
                   addr: port_log[index].addr, len: port_log[index].len});
  foreach (first[index]) if (first[index].at_edge < cut_edge) expected.push_back(first[index]);
  for (int index = 0; index < kept.size() && index < expected.size(); index++)
  if (kept[index].at_edge != expected[index].at_edge ||
        kept[index].write != expected[index].write || kept[index].addr != expected[index].addr ||
        kept[index].len != expected[index].len) begin
    check(0, $sformatf(
          "%0s: burst %0d %0s at START + %0d to 0x%010h, %0d beats, and in the first run %0s at START + %0d to 0x%010h, %0d beats",
          what,
          index,
          kept[index].write ? "AW" : "AR",
          kept[index].at_edge,
          kept[index].addr,
          kept[index].len + 1,
          expected[index].write ? "AW" : "AR",
          expected[index].at_edge,
          expected[index].addr,
          expected[index].len + 1
          ));
    return;
  end
  check_equal(kept.size(), expected.size(), {what, ": bursts against the first run"});
endfunction

// The reset's first edge is first_edge, or the next one that can be had
// when it is 0. Its first access writes INT_ENABLE, which the job after it
// needs for its end.
task automatic reset_for_job(input int clocks, input longint first_edge, input string what);
  logic [31:0] data;
  bit error, ready_first;
  if (first_edge > 0) begin
    do @(negedge clk); while (cycle < first_edge - 2);
    check_equal(cycle + 2, first_edge, {what, ": first edge of the reset"});
  end else begin
    @(negedge clk);
  end
  check(skr_tb_apb::queue.size() == 0 && skr_tb_apb::served == skr_tb_apb::issued, {
        what, ": APB idle before the reset"});
  reseed_value = seed_state(seed, 4);
  reseed_cycle = cycle + 1 + clocks;
  // A job still runs up to the first reset edge, so its windows close only
  // once reset is low.
  fork
    begin
      @(negedge rst_n);
      u_check.close_job();
    end
  join_none
  apb_request(APB_RESET_ACCESS, 1, REG_INT_ENABLE, IRQ_ALL, 4'hF, clocks, data, error, ready_first);
  check(ready_first, {what, ": PREADY low in the first clock after reset"});
  check(!error, {what, ": PSLVERR on the first access after reset"});
  last_cfg_code = 0;
  last_outcome  = 0;
  done_expected = 0;
  $display("%0s: %0s, %0d clock(s) of reset from edge %0d", test_name, what, clocks,
           reseed_cycle + 1 - clocks);
endtask

// The next job, started right behind its last register write.
task automatic run_next_job(input bit first, input string what);
  logic [31:0] counters[NUM_COUNTERS];
  prepare_again(next_job, NEXT_SLOT);
  write_job(next_job);
  u_check.open_job(next_job, NEXT_SLOT);
  port_log.delete();
  watchdog_limit = cycle + 16 + job_budget(next_job);
  job_number++;
  apb_write(REG_CTRL, 32'h1 << CTRL_START);
  start_edge = ctrl_edge;
  wait_end();
  for (int counter = 0; counter < NUM_COUNTERS; counter++)
    reg_read(REG_CNT_RESULTS + 12'(4 * counter), counters[counter]);
  if (first) begin
    copy_port_events(next_events);
    next_counters = counters;
    next_length   = end_edge - start_edge;
  end else begin
    compare_port_events(next_events, longint'(1) << 40, what);
    for (int counter = 0; counter < NUM_COUNTERS; counter++)
    check_equal(counters[counter], next_counters[counter], $sformatf(
                "%0s: counter 0x%03h against the first run", what, REG_CNT_RESULTS + 4 * counter));
    check_equal(end_edge - start_edge, next_length, {
                what, ": clocks from START to the end against the first run"});
  end
  expect_reg(REG_INT_ENABLE, IRQ_ALL, '1, {what, ": INT_ENABLE written in the first clock"});
  check_end(next_job, NEXT_SLOT, OUTCOME_COMPLETE, int'(next_job.query_count), 0, what);
  u_check.close_job();
endtask

// A run of the cut job with a reset at a phase of its first run.
task automatic cut_run(input string phase, input int clocks);
  longint point = phase_offset[phase];
  string  what = $sformatf("reset at START + %0d in the %0s", point, phase);
  prepare_again(cut_job, CUT_SLOT);
  write_job(cut_job);
  port_log.delete();
  start_job(cut_job, CUT_SLOT, 0, 1, replay_seed);
  wait (cycle >= start_edge + point - 4);
  compare_port_events(cut_events, point - 4, {what, ", before the reset"});
  check(irq !== 1'b1, {what, ": the job ended before the reset"});
  reset_for_job(clocks, start_edge + point, what);
endtask

task automatic test_reset_busy(input string cut_name);
  string next_name = "rand_q576_n257";
  int clocks = 1;
  void'($value$plusargs("NEXT_SETS=%s", next_name));
  void'($value$plusargs("RESET_CLOCKS=%d", clocks));
  prepare_set(next_name, NEXT_SLOT, next_job);
  prepare_set(cut_name, CUT_SLOT, cut_job);

  // first runs
  reset_for_job(clocks, 0, "first reset");
  run_next_job(1, "next job after the first reset");
  port_log.delete();
  measure_phases(cut_job, CUT_SLOT);
  copy_port_events(cut_events);

  reset_for_job(clocks, 0, "reset while idle");
  run_next_job(0, "next job after the reset while idle");
  cut_run("run", clocks);
  run_next_job(0, "next job after the reset in the run");
  cut_run("drain", clocks);
  run_next_job(0, "next job after the reset in the drain");
endtask
