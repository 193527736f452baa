// RESET IN THE KEYPOINT PHASE
// Each run of the cut frame and of the next frame follows a reset and the
// same frames as the first run of that frame, so it must repeat that run's
// port events clock for clock. The memory is reseeded at a fixed clock of
// each run to give it the same traffic.
longint reseed_cycle = -1;
int unsigned reseed_value = 1;

always @(negedge clk) if (cycle == reseed_cycle) u_mem.rand_state = reseed_value;

localparam int PROBE_CLOCKS = 32;  // between two reads of one counter

int unsigned reset_seed = 1;
longint run_start = 0;  // edge of the START access of the running frame
string cut_scene = "dense_128x64", cut_settings = "low_contrast";
int cut_stripe = 64;
string next_scene = "blobs_256x128", next_settings = "standard";
int next_stripe = 128, next_octaves = 2;

// first runs, edges counted from the START
aw_event_t cut_reads[$];
aw_event_t cut_writes[$];
aw_event_t next_reads[$];
aw_event_t next_writes[$];
counter_set_t next_counters;
longint next_done_lag = 0;

function automatic void copy_events(input aw_event_t source[$], input longint from_edge,
                                    output aw_event_t target[$]);
  target.delete();
  foreach (source[index])
  target.push_back('{at_edge: source[index].at_edge - from_edge, addr: source[index].addr,
                   len: source[index].len});
endfunction

// Events of this run before an edge, both counted from the START, against
// the first run. Only the first difference is reported.
function automatic void compare_events(input aw_event_t seen[$], input aw_event_t first[$],
                                       input longint cut_edge, input string kind,
                                       input string what);
  aw_event_t kept[$];
  aw_event_t expected[$];
  foreach (seen[index])
  if (seen[index].at_edge - run_start < cut_edge)
    kept.push_back('{at_edge: seen[index].at_edge - run_start, addr: seen[index].addr,
                   len: seen[index].len});
  foreach (first[index]) if (first[index].at_edge < cut_edge) expected.push_back(first[index]);
  for (int index = 0; index < kept.size() && index < expected.size(); index++)
  if (kept[index].at_edge != expected[index].at_edge || kept[index].addr != expected[index].addr ||
        kept[index].len != expected[index].len) begin
    check(0, $sformatf(
          "%0s: %0s burst %0d at START + %0d to 0x%010h, %0d beats, and in the first run at START + %0d to 0x%010h, %0d beats",
          what,
          kind,
          index,
          kept[index].at_edge,
          kept[index].addr,
          kept[index].len + 1,
          expected[index].at_edge,
          expected[index].addr,
          expected[index].len + 1
          ));
    return;
  end
  check_equal(kept.size(), expected.size(), {what, ": ", kind, " bursts against the first run"});
endfunction

// The reset's first edge is first_edge, or the next one that can be had
// when it is 0. Its first access writes INT_ENABLE, which the frame after
// it needs for DONE.
task automatic reset_with_access(input int clocks, input longint first_edge, input string what);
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
  reseed_value = seed_state(reset_seed, 4);
  reseed_cycle = cycle + 1 + clocks;
  // A frame still runs up to the first reset edge, so the quiet rule may
  // only start once reset is low.
  fork
    begin
      @(negedge rst_n);
      axi_quiet = 1;
    end
  join_none
  apb_request(APB_RESET_ACCESS, 1, REG_INT_ENABLE, IRQ_DONE, 4'hF, clocks, data, error,
              ready_first);
  check(ready_first, {what, ": PREADY low in the first clock after reset"});
  check(!error, {what, ": PSLVERR on the first access after reset"});
  host_read = 0;
  ring_base = 0;
  ring_size = 0;
  staged_regs.delete();
  skr_model_reset();
  clear_expected();
  $display("%0s: %0s, %0d clock(s) of reset from edge %0d", test_name, what, clocks,
           reseed_cycle + 1 - clocks);
endtask

task automatic arm_frame();
  take_staged_ring();
  arm_checker();
  u_mem.restart_counts();
  ar_log.delete();
  aw_log.delete();
  irq_rise_edge = -1;
  axi_quiet = 0;
  start_cycle = u_mem.cycle;
endtask

// The next frame, started right behind its last register write.
task automatic run_next_frame(input bit first, input string what);
  int count;
  counter_set_t counters;
  program_frame(next_scene, next_settings, 0, next_stripe, 0, next_octaves, 0, count);
  clear_expected();
  expect_model_records();
  arm_frame();
  apb_write(REG_CTRL, 1 << CTRL_START);
  run_start = apb_edge[int'(REG_CTRL)];
  wait_done(what);
  read_counter_set(int'(REG_CNT_CANDIDATES), counters);
  if (first) begin
    copy_events(ar_log, run_start, next_reads);
    copy_events(aw_log, run_start, next_writes);
    next_counters = counters;
    next_done_lag = irq_rise_edge - run_start;
  end else begin
    compare_events(ar_log, next_reads, longint'(1) << 40, "read", what);
    compare_events(aw_log, next_writes, longint'(1) << 40, "write", what);
    compare_counter_sets(counters, next_counters, 1, {what, ": counter against the first run"});
    check_equal(irq_rise_edge - run_start, next_done_lag, {
                what, ": clocks from START to DONE against the first run"});
  end
  expect_reg(REG_INT_ENABLE, IRQ_DONE, '1, {what, ": INT_ENABLE written in the first clock"});
  check_clean_end(count);
  $display("%0s: %0s: %0d records, DONE %0d clocks after the START", test_name, what, count,
           irq_rise_edge - run_start);
endtask

// The cut frame under a START at a planned edge.
task automatic start_cut_frame(input bit first, output int count);
  program_frame(cut_scene, cut_settings, 0, cut_stripe, 0, 1, 0, count);
  clear_expected();
  if (first) expect_model_records();
  apb_write(REG_INT_STATUS, IRQ_DONE);
  arm_frame();
  @(negedge clk);
  run_start = cycle + 6;
  reseed_value = seed_state(reset_seed, 5);
  reseed_cycle = run_start - 2;
  timed_write(REG_CTRL, 1 << CTRL_START, run_start);
endtask

// PROBES
// The first run of the cut frame reads CNT_KP_CYCLES and CNT_FRONT_CYCLES
// every PROBE_CLOCKS clocks until DONE. Counting every clock of a probe
// interval shows the keypoint path busy throughout, and a front count that
// stands still after the last stripe read shows its pairs done.
longint kp_probe[$];
longint front_probe[$];

task automatic probe_counters();
  logic [31:0] data;
  bit error, ready_first;
  longint limit = run_start + 10 * front_pairs() + 50_000;
  kp_probe.delete();
  front_probe.delete();
  for (longint at = run_start + PROBE_CLOCKS; irq !== 1'b1 && at < limit; at += PROBE_CLOCKS) begin
    apb_request(APB_TIMED, 0, REG_CNT_KP_CYCLES, 0, 0, int'(at), data, error, ready_first);
    kp_probe.push_back(longint'(data));
    apb_request(APB_TIMED, 0, REG_CNT_FRONT_CYCLES, 0, 0, int'(at + 4), data, error, ready_first);
    front_probe.push_back(longint'(data));
  end
endtask

// Two reset edges, counted from the START, inside probe intervals with the
// keypoint path busy: one while input is still read and one after the
// last input read with the front count standing still.
task automatic pick_cut_points(output longint fetch_point, output longint after_point);
  longint last_input = -1;
  longint input_end = IN_ADDR + longint'(staged_regs[int'(REG_IN_PITCH)]) * frame_h;
  int fetch_windows[$];
  int after_windows[$];
  foreach (cut_reads[index])
    if (cut_reads[index].addr >= IN_ADDR && cut_reads[index].addr < input_end)
      last_input = cut_reads[index].at_edge;
  for (int index = 0; index + 1 < kp_probe.size(); index++) begin
    longint low = PROBE_CLOCKS * longint'(index + 1);
    longint busy = kp_probe[index+1] - kp_probe[index];
    longint front = front_probe[index+1] - front_probe[index];
    if (busy != PROBE_CLOCKS) continue;
    if (front == PROBE_CLOCKS && low + PROBE_CLOCKS < last_input) fetch_windows.push_back(index);
    if (front == 0 && front_probe[index] > 0 && low > last_input) after_windows.push_back(index);
  end
  $display(
      "%0s: last input read at START + %0d, %0d busy intervals during the fetch and %0d after it",
      test_name, last_input, fetch_windows.size(), after_windows.size());
  check(last_input > 0, "the cut frame reads its input");
  check(fetch_windows.size() > 0, "a busy keypoint path during the fetch of the cut frame");
  check(after_windows.size() > 0, "a busy keypoint path after the fetch of the cut frame");
  if (fetch_windows.size() == 0 || after_windows.size() == 0) finish_run();
  fetch_point = PROBE_CLOCKS * longint'(fetch_windows[pick(host_rand, 0, fetch_windows.size()-1)] +
                                        1) + pick(host_rand, 8, PROBE_CLOCKS - 8);
  after_point = PROBE_CLOCKS * longint'(after_windows[pick(host_rand, 0, after_windows.size()-1)] +
                                        1) + pick(host_rand, 8, PROBE_CLOCKS - 8);
endtask

// A run of the cut frame with a reset at START + point.
task automatic cut_frame(input longint point, input int clocks, input string what);
  int count;
  start_cut_frame(0, count);
  wait (cycle >= run_start + point - 4);
  compare_events(ar_log, cut_reads, point - 4, "read", {what, ", before the reset"});
  compare_events(aw_log, cut_writes, point - 4, "write", {what, ", before the reset"});
  check(irq !== 1'b1, {what, ": DONE before the reset"});
  reset_with_access(clocks, run_start + point, what);
endtask

task automatic test_reset_keypoint();
  int clocks = 1, count;
  longint fetch_point, after_point;
  void'($value$plusargs("SEED=%d", reset_seed));
  void'($value$plusargs("RESET_CLOCKS=%d", clocks));
  void'($value$plusargs("CUT_SCENE=%s", cut_scene));
  void'($value$plusargs("CUT_SETTINGS=%s", cut_settings));
  void'($value$plusargs("CUT_STRIPE=%d", cut_stripe));
  void'($value$plusargs("NEXT_SCENE=%s", next_scene));
  void'($value$plusargs("NEXT_SETTINGS=%s", next_settings));
  void'($value$plusargs("NEXT_STRIPE=%d", next_stripe));
  void'($value$plusargs("NEXT_OCTAVES=%d", next_octaves));

  // first runs
  reset_with_access(clocks, 0, "first reset");
  run_next_frame(1, "next frame after the first reset");
  start_cut_frame(1, count);
  fork
    probe_counters();
    wait_done("cut frame undisturbed");
  join
  copy_events(ar_log, run_start, cut_reads);
  copy_events(aw_log, run_start, cut_writes);
  check_clean_end(count);
  pick_cut_points(fetch_point, after_point);

  reset_with_access(clocks, 0, "reset while idle");
  run_next_frame(0, "next frame after the reset while idle");
  cut_frame(fetch_point, clocks, $sformatf("reset at START + %0d during the fetch", fetch_point));
  run_next_frame(0, "next frame after the reset during the fetch");
  cut_frame(after_point, clocks, $sformatf("reset at START + %0d after the fetch", after_point));
  run_next_frame(0, "next frame after the reset after the fetch");
endtask
