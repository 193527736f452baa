`include "skr_tb_apb_master.svh"

// SETTINGS
localparam int PASS_QUERIES = NUM_PE * NUM_SLOTS;
localparam int MODEL_RUNS = 4;
// Jobs of different model runs never share memory.
localparam longint SLOT_OFFSET = 64'h1_0000_0000;
localparam logic [7:0] RESULT_FILL = 8'hA5;  // result beats never written keep it
localparam logic [31:0] IRQ_ALL = 32'h3;
localparam logic [31:0] ERR_ALL = 32'hF;

string sets_dir = "build/match/sets";
string traffic_name = "calm";
int unsigned seed = 1;
int unsigned test_rand = 1;
int job_number = 0;  // jobs started, picks the model run and the memory seed
int last_cfg_code = 0;  // STATUS.CFG_CODE keeps the last refused start's code
int last_outcome = 0;
bit done_expected = 0;  // STATUS.DONE of the last accepted job

// JOB TIMES
// Edges are counted as cycle counts them: the access phase of a START at
// edge S, the end of a job at edge E (BUSY falls), so BUSY is set for E - S clocks.
longint start_edge = 0;
longint end_edge = 0;
longint reseed_cycle = -1;
int unsigned reseed_value = 1;

// The memory draws its timing from a seed set between two edges, so a job
// started at the same offset after the seed sees the same traffic.
always @(negedge clk)
  if (cycle == reseed_cycle) begin
    u_mem.rand_state = reseed_value;
    u_mem.restart_counts();
  end

// TRAFFIC
function automatic void set_traffic(string name);
  traffic_name = name;
  case (name)
    "fast":
    u_mem.traffic = '{ready_percent: 100, latency_min: 1, latency_max: 4, gap_percent: 0};
    "calm":
    u_mem.traffic = '{ready_percent: 90, latency_min: 4, latency_max: 30, gap_percent: 5};
    "harsh":
    u_mem.traffic = '{ready_percent: 40, latency_min: 1, latency_max: 120, gap_percent: 40};
    "slow":
    u_mem.traffic = '{ready_percent: 60, latency_min: 150, latency_max: 400, gap_percent: 20};
    // mean read latency of 64 clocks
    "perf":
    u_mem.traffic = '{ready_percent: 100, latency_min: 32, latency_max: 96, gap_percent: 0};
    default: check(0, {"unknown traffic ", name});
  endcase
endfunction

// TEST SETS
function automatic longint parse_number(string text);
  longint value = 0;
  if (text.len() > 2 && text.substr(0, 1) == "0x") begin
    void'($sscanf(text.substr(2, text.len() - 1), "%h", value));
  end else begin
    void'($sscanf(text, "%d", value));
  end
  return value;
endfunction

// Loads a set's data shifted by offset and returns its job.
task automatic load_set(input string name, input longint offset, output match_job_t job);
  string path = {sets_dir, "/", name, "/job.txt"};
  int file = $fopen(path, "r");
  string line, key, first, second;
  int settings = 0;
  job = '{default: 0};
  check(file != 0, {"cannot open ", path});
  if (file == 0) finish_run();
  while ($fgets(
      line, file
  ) > 0) begin
    // The count that $sscanf returns on a short line differs between
    // simulators, so the fields are checked instead.
    key = "";
    first = "";
    second = "";
    void'($sscanf(line, "%s %s %s", key, first, second));
    if (key.len() == 0 || key.getc(0) == "#") continue;
    if (key == "load" && second.len() > 0) begin
      longint loaded = skr_match_model_load_file(
          {sets_dir, "/", name, "/", first}, parse_number(second) + offset
      );
      check(loaded > 0, {"cannot load ", first, " of ", name});
      continue;
    end
    settings++;
    case (key)
      "q_base": job.query_base = parse_number(first) + offset;
      "q_stride": job.query_stride = int'(parse_number(first));
      "q_count": job.query_count = int'(parse_number(first));
      "m_base": job.map_base = parse_number(first) + offset;
      "m_count": job.map_count = int'(parse_number(first));
      "r_base": job.result_base = parse_number(first) + offset;
      "ratio": job.ratio = int'(parse_number(first));
      default: check(0, {"unparsed line of ", path, ": ", line});
    endcase
  end
  $fclose(file);
  check(settings == 7, {"settings missing in ", path});
endtask

function automatic int slot_of(int number);
  return number % MODEL_RUNS;
endfunction

// Fills the result region, so that a beat never written is seen.
function automatic void fill_results(match_job_t job);
  for (longint addr = job.result_base; addr < result_end(job); addr++)
  skr_mem_write_byte(addr, int'(RESULT_FILL));
endfunction

// The set in memory for the next job, with its model run.
task automatic prepare_set(input string name, input int slot, output match_job_t job);
  int code;
  load_set(name, name.substr(0, 6) == "top_end" ? 0 : slot * SLOT_OFFSET, job);
  fill_results(job);
  code = model_run(slot, job, NUM_PE, NUM_SLOTS);
  check_equal(code, 0, {"start check code of set ", name});
endtask

// Runs the model again on a job already in memory.
task automatic prepare_again(input match_job_t job, input int slot);
  fill_results(job);
  check_equal(model_run(slot, job, NUM_PE, NUM_SLOTS), model_check(job), "model run");
endtask

// REGISTERS
task automatic write_job(input match_job_t job);
  apb_write(REG_Q_BASE_LO, job.query_base[31:0]);
  apb_write(REG_Q_BASE_HI, 32'(job.query_base[39:32]));
  apb_write(REG_Q_STRIDE, job.query_stride);
  apb_write(REG_Q_COUNT, job.query_count);
  apb_write(REG_M_BASE_LO, job.map_base[31:0]);
  apb_write(REG_M_BASE_HI, 32'(job.map_base[39:32]));
  apb_write(REG_M_COUNT, job.map_count);
  apb_write(REG_R_BASE_LO, job.result_base[31:0]);
  apb_write(REG_R_BASE_HI, 32'(job.result_base[39:32]));
  apb_write(REG_RATIO, job.ratio);
endtask

task automatic timed_write(input logic [11:0] addr, input logic [31:0] data, input longint at_edge);
  logic [31:0] ignored;
  bit error, ready_first;
  apb_request(APB_TIMED, 1, addr, data, 4'hF, int'(at_edge), ignored, error, ready_first);
  check(!error, $sformatf("PSLVERR on a timed write of 0x%03h", addr));
endtask

// A clock budget for the watchdog: eight beats per entry and slot row at
// a quarter of the bus rate, and room for loads, drains and latency.
function automatic longint job_budget(match_job_t job);
  longint rows = (longint'(job.query_count) + NUM_PE - 1) / NUM_PE;
  longint passes = (longint'(job.query_count) + PASS_QUERIES - 1) / PASS_QUERIES;
  return 32 * 8 * rows * job.map_count + passes * (64 * PASS_QUERIES + 20_000) + 50_000;
endfunction

// START AND END
// The START goes out at an edge given in advance, and the memory is seeded
// just before it.
task automatic start_job(input match_job_t job, input int slot, input longint at_edge = 0,
                         input bit accepted = 1, input int memory_seed = -1);
  longint edge_now = at_edge > 0 ? at_edge : cycle + 6;
  reseed_value = seed_state(seed, memory_seed >= 0 ? memory_seed : 100 + job_number);
  reseed_cycle = edge_now - 2;
  if (accepted) u_check.open_job(job, slot);
  watchdog_limit = edge_now + job_budget(job);
  job_number++;
  timed_write(REG_CTRL, 32'h1 << CTRL_START, edge_now);
  start_edge = edge_now;
endtask

task automatic wait_end();
  wait (irq_rise > start_edge);
  end_edge = irq_rise - 1;
endtask

task automatic run_set(input string name, output match_job_t job, output int slot);
  slot = slot_of(job_number);
  prepare_set(name, slot, job);
  write_job(job);
  start_job(job, slot);
  wait_end();
endtask

// CHECKS AT THE END OF A JOB
// results_expected < 0 takes CNT_RESULTS as read, which must end a burst of
// the model's plan.
task automatic check_end(input match_job_t job, input int slot, input int outcome,
                         input int results_expected, input logic [31:0] err_expected,
                         input string what);
  logic [31:0] value;
  int results;
  int passes = skr_match_model_pass_count(slot);
  longint busy_clocks;
  longint busy_low;
  longint run_clocks;
  longint beats;
  longint beats_low;
  longint beats_high;
  int unsigned words[4];
  logic [127:0] beat;
  bit boundary;

  reg_read(REG_STATUS, value);
  check_equal(value[STATUS_BUSY], 0, {what, ": STATUS.BUSY"});
  check_equal(value[STATUS_DONE], 1, {what, ": STATUS.DONE"});
  check_equal(value[STATUS_OUTCOME_LSB+:2], outcome, {what, ": STATUS.OUTCOME"});
  check_equal(value[STATUS_CFG_CODE_LSB+:4], last_cfg_code, {what, ": STATUS.CFG_CODE"});
  last_outcome  = outcome;
  done_expected = 1;
  expect_reg(REG_INT_STATUS, {30'd0, outcome >= 2, 1'b1}, IRQ_ALL, {what, ": INT_STATUS"});
  expect_reg(REG_ERR_INFO, err_expected, ERR_ALL, {what, ": ERR_INFO"});

  // counters
  reg_read(REG_CNT_RESULTS, value);
  results = int'(value);
  if (results_expected >= 0) begin
    check_equal(results, results_expected, {what, ": CNT_RESULTS"});
  end else begin
    boundary = results == 0 || results == int'(job.query_count);
    for (int burst = 0; burst < skr_match_model_burst_count(slot); burst++)
    if (skr_match_model_burst_first(slot, burst) == results) boundary = 1;
    check(boundary, $sformatf("%0s: CNT_RESULTS %0d ends no write burst", what, results));
  end
  if (results < 0 || results > int'(job.query_count)) results = 0;
  expect_reg(REG_CNT_PASSED, skr_match_model_passed_before(slot, results), '1, {what, ": CNT_PASSED"
             });
  expect_reg(REG_CNT_PASSES, skr_match_model_passes_before(slot, results), '1, {what, ": CNT_PASSES"
             });
  // The counters are cleared once the checks pass, up to CHECK_CLOCKS_MAX
  // clocks after the START, and count BUSY clocks from there.
  reg_read(REG_CNT_BUSY_CLOCKS, value);
  busy_clocks = value;
  busy_low = end_edge - start_edge - longint'(CHECK_CLOCKS_MAX);
  check(busy_clocks <= end_edge - start_edge && busy_clocks >= busy_low, $sformatf(
        "%0s: CNT_BUSY_CLOCKS %0d for BUSY from edge %0d to edge %0d",
        what,
        busy_clocks,
        start_edge,
        end_edge
        ));
  reg_read(REG_CNT_RUN_CLOCKS, value);
  run_clocks = value;
  reg_read(REG_CNT_ARRAY_BEATS, value);
  beats = value;
  case (outcome)
    OUTCOME_COMPLETE: begin
      beats_low  = skr_match_model_array_beats(slot, passes);
      beats_high = beats_low;
    end
    OUTCOME_READ_ERROR: begin
      beats_low = skr_match_model_array_beats(slot, skr_match_model_passes_before(slot, results));
      beats_high =
          skr_match_model_array_beats(slot, skr_match_model_passes_before(slot, results) + 1);
    end
    default: begin
      beats_low  = skr_match_model_array_beats(slot, skr_match_model_passes_before(slot, results));
      beats_high = skr_match_model_array_beats(slot, passes);
    end
  endcase
  check(beats >= beats_low && beats <= beats_high, $sformatf(
        "%0s: CNT_ARRAY_BEATS %0d outside [%0d, %0d]", what, beats, beats_low, beats_high));
  // Every map byte is read once per pass, and every query byte once.
  if (outcome == OUTCOME_COMPLETE) begin
    check_equal(u_check.map_beats_of(slot), 8 * longint'(job.map_count) * passes, {
                what, ": map beats read"});
    if (job.query_stride == 128)
      check_equal(u_check.query_beats_of(slot), 8 * longint'(job.query_count), {
                  what, ": query beats read"});
    else
      check(u_check.query_beats_of(slot) >= 8 * longint'(job.query_count), $sformatf(
            "%0s: %0d query beats read", what, u_check.query_beats_of(slot)));
  end
  check(run_clocks >= beats && run_clocks <= busy_clocks, $sformatf(
        "%0s: CNT_RUN_CLOCKS %0d outside [%0d, %0d]", what, run_clocks, beats, busy_clocks));

  // results in memory and on the bus
  for (int query = 0; query < int'(job.query_count); query++) begin
    longint addr = job.result_base + 16 * longint'(query);
    int times = u_check.written(slot, query);
    skr_mem_read_beat(addr, words);
    for (int word = 0; word < 4; word++) beat[32*word+:32] = words[word];
    if (query < results) begin
      if (beat !== model_result(slot, query))
        check(0, $sformatf(
              "%0s: result %0d in memory %032h, expected %032h",
              what,
              query,
              beat,
              model_result(
                  slot, query
              )
              ));
      if (times != 1) check(0, $sformatf("%0s: result %0d written %0d times", what, query, times));
    end else if (outcome == OUTCOME_WRITE_ERROR) begin
      if (beat !== {16{RESULT_FILL}} && beat !== model_result(slot, query))
        check(0, $sformatf("%0s: result %0d past CNT_RESULTS holds %032h", what, query, beat));
    end else begin
      if (beat !== {16{RESULT_FILL}} || times != 0)
        check(0, $sformatf(
              "%0s: result %0d past CNT_RESULTS written %0d times, memory %032h",
              what,
              query,
              times,
              beat
              ));
    end
  end
  check(1, {what, ": results"});
  $display("%0s: %0s: outcome %0d, %0d of %0d results, %0d busy clocks, %0d run clocks, %0d beats",
           test_name, what, outcome, results, job.query_count, busy_clocks, run_clocks, beats);

  // clear for the next job
  apb_write(REG_INT_STATUS, IRQ_ALL);
  apb_write(REG_ERR_INFO, ERR_ALL);
  expect_reg(REG_INT_STATUS, 0, '1, {what, ": INT_STATUS after W1C"});
  expect_reg(REG_ERR_INFO, 0, '1, {what, ": ERR_INFO after W1C"});
  check_equal(irq, 0, {what, ": o_irq after W1C"});
endtask

task automatic run_and_check(input string name);
  match_job_t job;
  int slot;
  run_set(name, job, slot);
  check_end(job, slot, OUTCOME_COMPLETE, int'(job.query_count), 0, name);
  u_check.close_job();
endtask

// TESTS
// Every set named in +SETS, back to back.
task automatic test_sets(input string list);
  string name = "";
  for (int index = 0; index <= list.len(); index++) begin
    if (index == list.len() || list.getc(index) == ",") begin
      if (name.len() > 0) run_and_check(name);
      name = "";
    end else begin
      name = {name, string'(list.getc(index))};
    end
  end
endtask

typedef struct {
  logic [11:0] addr;
  logic [31:0] mask;
} field_t;

task automatic test_regs();
  logic [31:0] value;
  field_t fields[$];

  expect_reg(REG_ID, ID_VALUE, '1, "ID");
  expect_reg(REG_BUILD,
             32'(NUM_SLOTS) << BUILD_SLOTS_LSB | 32'(NUM_PE) << BUILD_PE_LSB |
             32'(VERSION) << BUILD_VERSION_LSB,
             '1, "BUILD");
  expect_reg(REG_CTRL, 0, '1, "CTRL reads 0");
  expect_reg(REG_STATUS, 0, '1, "STATUS after reset");
  expect_reg(REG_INT_ENABLE, 0, '1, "INT_ENABLE after reset");
  expect_reg(REG_INT_STATUS, 0, '1, "INT_STATUS after reset");
  expect_reg(REG_ERR_INFO, 0, '1, "ERR_INFO after reset");
  for (int counter = 0; counter < NUM_COUNTERS; counter++)
    expect_reg(REG_CNT_RESULTS + 12'(4 * counter), 0, '1, $sformatf(
               "counter %0d after reset", counter));

  // staged and live read-write fields keep their own bits
  fields.push_back('{REG_INT_ENABLE, 32'h3});
  fields.push_back('{REG_Q_BASE_LO, 32'hFFFF_FFFF});
  fields.push_back('{REG_Q_BASE_HI, 32'hFF});
  fields.push_back('{REG_Q_STRIDE, 32'hFFFF});
  fields.push_back('{REG_Q_COUNT, 32'hFFFF});
  fields.push_back('{REG_M_BASE_LO, 32'hFFFF_FFFF});
  fields.push_back('{REG_M_BASE_HI, 32'hFF});
  fields.push_back('{REG_M_COUNT, 32'h1_FFFF});
  fields.push_back('{REG_R_BASE_LO, 32'hFFFF_FFFF});
  fields.push_back('{REG_R_BASE_HI, 32'hFF});
  fields.push_back('{REG_RATIO, 32'hFFFF});
  foreach (fields[index]) begin
    logic [31:0] pattern = xorshift(test_rand);
    string name = "field";
    expect_reg(fields[index].addr, 0, '1, {name, " after reset"});
    apb_write(fields[index].addr, '1);
    expect_reg(fields[index].addr, fields[index].mask, '1, {name, " written with ones"});
    apb_write(fields[index].addr, pattern);
    expect_reg(fields[index].addr, pattern & fields[index].mask, '1, {name, " pattern"});
    // one byte lane at a time
    for (int lane = 0; lane < 4; lane++) begin
      logic [31:0] data = ~pattern;
      apb_write(fields[index].addr, data, 4'(1 << lane));
      pattern = pattern & ~(32'hFF << 8 * lane) | data & (32'hFF << 8 * lane);
      expect_reg(fields[index].addr, pattern & fields[index].mask, '1, $sformatf(
                 "%0s byte lane %0d", name, lane));
    end
    apb_write(fields[index].addr, 0);
  end

  // read-only registers ignore writes without an error
  apb_write(REG_ID, 0);
  expect_reg(REG_ID, ID_VALUE, '1, "ID after a write");
  apb_write(REG_BUILD, 0);
  apb_write(REG_STATUS, '1 & ~32'h3);
  expect_reg(REG_STATUS, 0, '1, "STATUS after a write");
  apb_write(REG_CNT_RESULTS, '1);
  expect_reg(REG_CNT_RESULTS, 0, '1, "CNT_RESULTS after a write");
  apb_write(REG_CTRL, 32'h1 << CTRL_STOP);
  expect_reg(REG_STATUS, 0, '1, "STATUS after a stop while idle");
  expect_reg(REG_ERR_INFO, 0, '1, "ERR_INFO after a stop while idle");

  // unmapped addresses
  for (int probe = 0; probe < 8; probe++) begin
    logic [11:0] addr;
    case (probe)
      0: addr = 12'h01C;
      1: addr = 12'h03C;
      2: addr = 12'h068;
      3: addr = 12'h0FC;
      4: addr = 12'h118;
      5: addr = 12'h200;
      6: addr = 12'h800;
      default: addr = 12'hFFC;
    endcase
    apb_read(addr, value, 1);
    check_equal(value, 0, $sformatf("read of unmapped 0x%03h", addr));
    apb_write(addr, '1, 4'hF, 1);
  end
  // bits 1:0 of the address are ignored
  apb_read(REG_ID | 12'h3, value);
  check_equal(value, ID_VALUE, "ID at offset 3");
  check_equal(irq, 0, "o_irq with nothing enabled");
endtask

// A refused start for each code, each followed by a good job.
function automatic match_job_t refused_job(int code, match_job_t good);
  match_job_t job = good;
  case (code)
    1: job.query_count = 0;
    2: job.map_count = 1;
    3: job.query_base = good.query_base + 8;
    4: job.query_stride = 112;
    5: job.map_base = good.map_base + 4;
    6: job.result_base = good.result_base + 1;
    7: job.query_base = (64'h1 << 40) - (longint'(good.query_count) - 1) * good.query_stride - 112;
    8: job.map_base = (64'h1 << 40) - 128 * longint'(good.map_count) + 16;
    9: job.result_base = (64'h1 << 40) - 16 * longint'(good.query_count) + 16;
    // the result region in the gap between two queries
    10: begin
      job.query_stride = 512;
      job.result_base  = good.query_base + 128;
      job.query_count  = 2;
    end
    11: job.result_base = map_end(good) - 16;
    default: ;
  endcase
  return job;
endfunction

task automatic test_refuse(input int only_code, input string good_set);
  match_job_t good;
  match_job_t bad;
  logic [31:0] value;
  logic [31:0] counters[NUM_COUNTERS];
  int slot;
  for (int code = 1; code <= 11; code++) begin
    if (only_code != 0 && code != only_code) continue;
    slot = slot_of(job_number);
    prepare_set(good_set, slot, good);
    bad = refused_job(code, good);
    check_equal(model_check(bad), code, $sformatf("model code of the job made for code %0d", code));
    write_job(bad);
    for (int counter = 0; counter < NUM_COUNTERS; counter++)
    reg_read(REG_CNT_RESULTS + 12'(4 * counter), counters[counter]);
    start_job(bad, slot, 0, 0);
    // BUSY clears within CHECK_CLOCKS_MAX of the START access
    wait (cycle >= start_edge + CHECK_CLOCKS_MAX);
    reg_read(REG_STATUS, value);
    check_equal(value[STATUS_BUSY], 0, $sformatf(
                "code %0d: BUSY after %0d clocks", code, CHECK_CLOCKS_MAX));
    check_equal(value[STATUS_CFG_CODE_LSB+:4], code, $sformatf("code %0d: STATUS.CFG_CODE", code));
    check_equal(value[STATUS_DONE], done_expected, $sformatf("code %0d: STATUS.DONE unchanged", code
                ));
    check_equal(value[STATUS_OUTCOME_LSB+:2], last_outcome, $sformatf(
                "code %0d: STATUS.OUTCOME unchanged", code));
    last_cfg_code = code;
    expect_reg(REG_ERR_INFO, 32'h1 << ERR_CFG, '1, $sformatf("code %0d: ERR_INFO", code));
    expect_reg(REG_INT_STATUS, 32'h1 << INT_ERROR, '1, $sformatf("code %0d: INT_STATUS", code));
    check_equal(irq, 1, $sformatf("code %0d: o_irq", code));
    for (int counter = 0; counter < NUM_COUNTERS; counter++)
    expect_reg(REG_CNT_RESULTS + 12'(4 * counter), counters[counter], '1, $sformatf(
               "code %0d: counter %0d unchanged", code, counter));
    apb_write(REG_INT_STATUS, IRQ_ALL);
    apb_write(REG_ERR_INFO, ERR_ALL);

    // and a good job
    write_job(good);
    prepare_again(good, slot);
    start_job(good, slot);
    wait_end();
    check_end(good, slot, OUTCOME_COMPLETE, int'(good.query_count), 0, $sformatf(
              "job after code %0d", code));
    u_check.close_job();
  end
endtask

// UPSETS
int replay_seed = 7;  // memory seed of every run of a replayed job
// A stop, a read error or a write error of a job, or none.
typedef struct {
  string  kind;
  longint stop_offset;  // clocks from the START to the STOP
  longint error_low;    // a read error on a burst touching [low, low + 16)
  int     error_touch;  // at its n-th touch
  int     error_burst;  // a write error on the n-th write burst
} upset_t;

function automatic void arm_upset(upset_t upset);
  u_mem.read_error_low = 0;
  u_mem.read_error_high = 0;
  u_mem.read_error_touch = 0;
  u_mem.write_error_burst = 0;
  if (upset.kind == "read_error") begin
    u_mem.read_error_low   = upset.error_low;
    u_mem.read_error_high  = upset.error_low + 16;
    u_mem.read_error_touch = upset.error_touch;
  end
  if (upset.kind == "write_error") u_mem.write_error_burst = upset.error_burst;
endfunction

// The job runs twice under the same upset and memory seed. The first run is
// checked and gives the clock of its end. The second puts a START at that
// edge plus late: at the end itself it is ignored, and in the first clock
// after the end it starts the next job, which keeps the job's data but
// fewer queries and another ratio, staged while the job runs.
task automatic replay_job(input match_job_t job, input int slot, input upset_t upset,
                          input int outcome, input int results_expected,
                          input logic [31:0] err_expected, input int late, input string what);
  match_job_t next = job;
  int next_slot = slot_of(slot + 1);
  longint length = 0;
  int unsigned tickets[$];
  next.query_count = job.query_count > 3 ? job.query_count - 3 : 1;
  next.ratio = job.ratio ^ 32'h5A5A;

  for (int round = 0; round < 2; round++) begin
    prepare_again(job, slot);
    write_job(job);
    arm_upset(upset);
    start_job(job, slot, 0, 1, replay_seed);
    apb_write(REG_Q_COUNT, next.query_count);
    apb_write(REG_RATIO, next.ratio);
    // The STOP and the next START are queued together, so that the START
    // can follow the STOP's access phase by two clocks.
    if (upset.kind == "stop")
      tickets.push_back(
          skr_tb_apb::post(
          APB_TIMED, 1, REG_CTRL, 32'h1 << CTRL_STOP, 4'hF, int'(start_edge + upset.stop_offset)));
    if (round == 1) begin
      check(
          cycle + 4 < start_edge + length + late && (upset.kind != "stop" ||
            upset.stop_offset + 2 <= length + late),
          $sformatf(
          "%0s: the job ends %0d clocks after its start, too soon for the next START", what, length
          ));
      tickets.push_back(
          skr_tb_apb::post(
          APB_TIMED, 1, REG_CTRL, 32'h1 << CTRL_START, 4'hF, int'(start_edge + length + late)));
    end
    wait_end();
    arm_upset('{kind: "none", default: 0});
    if (round == 0) begin
      collect_writes(tickets);
      length = end_edge - start_edge;
      check_end(job, slot, outcome, results_expected, err_expected, what);
      u_check.close_job();
      prepare_again(next, next_slot);
      continue;
    end

    check_equal(end_edge - start_edge, length, {what, ": end of the repeated run"});
    if (late == 0) begin
      collect_writes(tickets);
      check_end(job, slot, outcome, results_expected, err_expected | 32'h1 << ERR_START_BUSY, {
                what, ", START in the clock it ends"});
      u_check.close_job();
      break;
    end

    // the next job is checked from its first possible request on
    u_check.open_job(next, next_slot);
    collect_writes(tickets);
    start_edge = end_edge + 1;
    job_number++;
    watchdog_limit = start_edge + job_budget(next);
    check_busy_started(what);
    apb_write(REG_INT_STATUS, IRQ_ALL);
    apb_write(REG_ERR_INFO, ERR_ALL);
    wait_end();
    check_end(next, next_slot, OUTCOME_COMPLETE, int'(next.query_count), 0, {
              what, ", the job started in the first clock after it"});
    u_check.close_job();
  end
endtask

task automatic collect_writes(ref int unsigned tickets[$]);
  logic [31:0] ignored;
  bit error, ready_first;
  while (tickets.size() > 0) begin
    skr_tb_apb::collect(tickets.pop_front(), ignored, error, ready_first);
    check(!error, "PSLVERR on a write of CTRL");
  end
endtask

// The START after the end was accepted: once its checks have passed, BUSY
// is set and DONE is clear.
task automatic check_busy_started(input string what);
  logic [31:0] value;
  wait (cycle >= start_edge + CHECK_CLOCKS_MAX);
  reg_read(REG_STATUS, value);
  if (value[STATUS_BUSY] == 1) check_equal(value[STATUS_DONE], 0, {what, ": DONE of the next job"});
  else check(0, {what, ": the START in the first clock after the end was not accepted"});
endtask

// PHASES OF A JOB
// An undisturbed run of the job gives the clocks, counted from the START,
// at which each phase is under way.
longint phase_offset[string];

task automatic measure_phases(input match_job_t job, input int slot);
  longint query_read;
  longint run_seen;
  longint second_aw;
  prepare_again(job, slot);
  write_job(job);
  start_job(job, slot, 0, 1, replay_seed);
  wait_end();
  query_read = u_check.first_query_read_cycle;
  run_seen   = u_check.half_map_cycle;
  second_aw  = u_check.second_aw_cycle;
  // a job of one write burst is written from its first AW on
  if (skr_match_model_burst_count(slot) == 1) second_aw = u_check.first_aw_cycle;
  check_end(job, slot, OUTCOME_COMPLETE, int'(job.query_count), 0, "undisturbed job");
  check(query_read > 0 && run_seen > 0 && second_aw > 0 && u_check.first_aw_cycle > 0,
        "a phase of the undisturbed job was not seen");
  // the two staged writes after the START take up to 16 clocks
  phase_offset["load"]  = query_read - start_edge + 16;
  phase_offset["run"]   = run_seen - start_edge;
  phase_offset["drain"] = u_check.first_aw_cycle - start_edge - 4;
  phase_offset["write"] = second_aw - start_edge + 1;
  u_check.close_job();
  $display("%0s: load, run, drain and write at %0d, %0d, %0d and %0d clocks after the start",
           test_name, phase_offset["load"], phase_offset["run"], phase_offset["drain"],
           phase_offset["write"]);
endtask

// TESTS OF UPSETS
task automatic test_stop(input string name, input string phase);
  match_job_t job;
  int slot = slot_of(job_number);
  upset_t upset = '{kind: "stop", default: 0};
  prepare_set(name, slot, job);
  measure_phases(job, slot);
  check(phase_offset.exists(phase), {"unknown phase ", phase});
  upset.stop_offset = phase_offset[phase];
  replay_job(job, slot, upset, OUTCOME_STOPPED, -1, 0, 1, {"stop in ", phase});
endtask

// A STOP whose access phase meets the read error's R beat. The job ends
// with outcome 1 or 2, and AXI_READ is set either way.
task automatic test_stop_with_error(input string name);
  match_job_t job;
  int slot = slot_of(job_number);
  upset_t upset = '{kind: "read_error", default: 0};
  longint error_edge = -1;
  int unsigned ticket;
  logic [31:0] status;
  logic [31:0] ignored;
  bit error, ready_first;
  prepare_set(name, slot, job);
  upset.error_low   = job.map_base + 128 * longint'(job.map_count / 2) + 32;
  upset.error_touch = 1;
  for (int round = 0; round < 2; round++) begin
    prepare_again(job, slot);
    write_job(job);
    arm_upset(upset);
    start_job(job, slot, 0, 1, replay_seed);
    if (round == 1)
      ticket = skr_tb_apb::post(
          APB_TIMED, 1, REG_CTRL, 32'h1 << CTRL_STOP, 4'hF, int'(start_edge + error_edge)
      );
    // the error beat is driven after this edge and taken at the next
    wait (u_mem.read_errors_sent > 0);
    @(negedge clk);
    if (round == 0) error_edge = cycle + 1 - start_edge;
    wait_end();
    arm_upset('{kind: "none", default: 0});
    if (round == 1) skr_tb_apb::collect(ticket, ignored, error, ready_first);
    reg_read(REG_STATUS, status);
    if (round == 0)
      check_end(job, slot, OUTCOME_READ_ERROR, 0, 32'h1 << ERR_AXI_READ, "read error in pass 0");
    else if (status[STATUS_OUTCOME_LSB+:2] == OUTCOME_STOPPED)
      check_end(job, slot, OUTCOME_STOPPED, -1, 32'h1 << ERR_AXI_READ, "STOP with the read error");
    else
      check_end(job, slot, OUTCOME_READ_ERROR, 0, 32'h1 << ERR_AXI_READ,
                "STOP with the read error");
    u_check.close_job();
  end
  run_and_check("rand_q9_n257");
endtask

// A read error on a beat of the first query of a pass, or of a map entry
// at its reading for that pass.
task automatic test_read_error(input string name, input string where, input int pass);
  match_job_t job;
  int slot = slot_of(job_number);
  int first;
  upset_t upset = '{kind: "read_error", default: 0};
  prepare_set(name, slot, job);
  if (pass >= skr_match_model_pass_count(slot)) begin
    check(0, $sformatf("set %0s has no pass %0d", name, pass));
    return;
  end
  first = skr_match_model_pass_first(slot, pass);
  if (where == "query") begin
    upset.error_low   = job.query_base + longint'(first) * job.query_stride + 48;
    upset.error_touch = 1;
  end else begin
    upset.error_low   = job.map_base + 128 * longint'(job.map_count / 2) + 32;
    upset.error_touch = pass + 1;
  end
  replay_job(job, slot, upset, OUTCOME_READ_ERROR, first, 32'h1 << ERR_AXI_READ, 1, $sformatf(
             "read error in the %0s reads of pass %0d", where, pass));
endtask

task automatic test_write_error(input string name, input string which);
  match_job_t job;
  int slot = slot_of(job_number);
  int bursts;
  int burst;
  upset_t upset = '{kind: "write_error", default: 0};
  prepare_set(name, slot, job);
  bursts = skr_match_model_burst_count(slot);
  burst = which == "first" ? 0 : which == "last" ? bursts - 1 : bursts / 2;
  upset.error_burst = burst + 1;
  replay_job(job, slot, upset, OUTCOME_WRITE_ERROR, skr_match_model_burst_first(slot, burst),
             32'h1 << ERR_AXI_WRITE, 1, $sformatf("write error on burst %0d of %0d", burst, bursts
             ));
endtask

// A START in the clock a job ends, and one in the first clock after it.
task automatic test_end_start(input string name);
  match_job_t job;
  int slot = slot_of(job_number);
  upset_t upset = '{kind: "none", default: 0};
  prepare_set(name, slot, job);
  replay_job(job, slot, upset, OUTCOME_COMPLETE, int'(job.query_count), 0, 0, "complete job");
  replay_job(job, slot, upset, OUTCOME_COMPLETE, int'(job.query_count), 0, 1, "complete job");
endtask

// RESET IN MID-JOB
task automatic test_reset(input string name, input string phase);
  match_job_t job;
  int slot = slot_of(job_number);
  logic [31:0] data;
  bit error, ready_first;
  prepare_set(name, slot, job);
  measure_phases(job, slot);
  check(phase_offset.exists(phase), {"unknown phase ", phase});
  prepare_again(job, slot);
  write_job(job);
  start_job(job, slot);
  wait (cycle >= start_edge + phase_offset[phase] - 1);

  // setup phase in the last clock of reset, a START in the first clock after it
  apb_request(APB_RESET_ACCESS, 1, REG_CTRL, 32'h1 << CTRL_START, 4'hF, 3, data, error,
              ready_first);
  u_check.close_job();
  start_edge = cycle;
  check(ready_first, "PREADY low in the first clock after reset");
  check(!error, "PSLVERR on the first access after reset");
  last_cfg_code = 0;
  last_outcome  = 0;
  done_expected = 0;
  // the staged registers are back at 0, so the START is refused with code 1
  wait (cycle >= start_edge + CHECK_CLOCKS_MAX);
  reg_read(REG_STATUS, data);
  check_equal(data, 32'(CFG_QUERY_COUNT) << STATUS_CFG_CODE_LSB,
              "STATUS after the START after reset");
  expect_reg(REG_ERR_INFO, 32'h1 << ERR_CFG, '1, "ERR_INFO after the START after reset");
  last_cfg_code = CFG_QUERY_COUNT;
  for (int counter = 0; counter < NUM_COUNTERS; counter++)
    expect_reg(REG_CNT_RESULTS + 12'(4 * counter), 0, '1, $sformatf(
               "counter %0d after reset", counter));
  expect_reg(REG_INT_ENABLE, 0, '1, "INT_ENABLE after reset");
  expect_reg(REG_Q_COUNT, 0, '1, "Q_COUNT after reset");
  apb_write(REG_INT_STATUS, IRQ_ALL);
  apb_write(REG_ERR_INFO, ERR_ALL);
  apb_write(REG_INT_ENABLE, IRQ_ALL);
  run_and_check("rand_q9_n257");
  run_and_check(name);
endtask

// RANDOM JOBS
// Sizes, stride, ratio and bases drawn from the seed, and descriptors of
// the full byte range or of a narrow one, where equal distances are common.
localparam longint RANDOM_BASE = 64'h20_0000_0000;

function automatic void random_bytes(longint addr, int count, int high);
  for (int index = 0; index < count; index++)
  skr_mem_write_byte(addr + index, int'(pick(test_rand, 0, high)));
endfunction

task automatic random_job(input int slot, input int query_max, input int map_max,
                          output match_job_t job);
  longint base = RANDOM_BASE + slot * SLOT_OFFSET;
  int high = pick(test_rand, 0, 1) ? 255 : 3;
  job.query_count = pick(test_rand, 1, query_max);
  job.map_count = pick(test_rand, 2, map_max);
  job.query_stride = 128 + 16 * pick(test_rand, 0, 8);
  job.ratio = pick(test_rand, 0, 65535);
  job.query_base = base + 16 * pick(test_rand, 0, 1023);
  job.map_base = base + 64'h100_0000 + 16 * pick(test_rand, 0, 1023);
  job.result_base = base + 64'h200_0000 + 16 * pick(test_rand, 0, 1023);
  random_bytes(job.query_base, int'(query_end(job) - job.query_base), high);
  random_bytes(job.map_base, int'(map_end(job) - job.map_base), high);
  fill_results(job);
  check_equal(model_run(slot, job, NUM_PE, NUM_SLOTS), 0, {"start check code of ", job_text(job)});
endtask

task automatic test_random(input int jobs);
  match_job_t job;
  int slot;
  for (int index = 0; index < jobs; index++) begin
    slot = slot_of(job_number);
    random_job(slot, PASS_QUERIES + NUM_PE + 1, 300, job);
    $display("%0s: job %0d: %0s", test_name, index, job_text(job));
    write_job(job);
    start_job(job, slot);
    wait_end();
    check_end(job, slot, OUTCOME_COMPLETE, int'(job.query_count), 0, $sformatf(
              "random job %0d", index));
    u_check.close_job();
  end
endtask

// Random jobs of up to six passes over a short map, each with one upset: a
// read error on a query or map beat of a random pass, a write error on a
// random burst, or a STOP between the staged writes and the drain.
task automatic test_random_upsets(input int jobs);
  match_job_t job;
  upset_t upset;
  int slot;
  int pass;
  int first;
  int burst;
  int kind;
  for (int index = 0; index < jobs; index++) begin
    slot = slot_of(job_number);
    random_job(slot, 6 * PASS_QUERIES + 3, 24, job);
    kind  = pick(test_rand, 0, 3);
    pass  = pick(test_rand, 0, skr_match_model_pass_count(slot) - 1);
    first = skr_match_model_pass_first(slot, pass);
    $display("%0s: job %0d: %0s, upset %0d in pass %0d", test_name, index, job_text(job), kind,
             pass);
    case (kind)
      0, 1: begin
        upset = '{kind: "read_error", default: 0};
        if (kind == 0) begin
          upset.error_low = job.query_base + longint'(first) * job.query_stride +
              16 * pick(test_rand, 0, 7);
          upset.error_touch = 1;
        end else begin
          upset.error_low   = job.map_base + 16 * pick(test_rand, 0, 8 * job.map_count - 1);
          upset.error_touch = pass + 1;
        end
        replay_job(job, slot, upset, OUTCOME_READ_ERROR, first, 32'h1 << ERR_AXI_READ, 1, $sformatf(
                   "random job %0d, read error in pass %0d", index, pass));
      end
      2: begin
        upset = '{kind: "write_error", default: 0};
        burst = pick(test_rand, 0, skr_match_model_burst_count(slot) - 1);
        upset.error_burst = burst + 1;
        replay_job(job, slot, upset, OUTCOME_WRITE_ERROR, skr_match_model_burst_first(slot, burst),
                   32'h1 << ERR_AXI_WRITE, 1, $sformatf(
                   "random job %0d, write error on burst %0d", index, burst));
      end
      default: begin
        measure_phases(job, slot);
        upset = '{kind: "stop", default: 0};
        // after the two staged writes that follow the START
        upset.stop_offset = pick(test_rand, 20, int'(phase_offset["drain"]) + 4);
        replay_job(job, slot, upset, OUTCOME_STOPPED, -1, 0, 1, $sformatf(
                   "random job %0d, STOP %0d clocks after the START", index, upset.stop_offset));
      end
    endcase
  end
endtask

// WRITES BEHIND AN AWREADY THAT WAITS FOR WVALID
localparam longint STOP_END_CLOCKS = 5000;  // watchdog after the STOP
int aw_rises = 0;  // bursts whose AWVALID has risen
int w_lasts = 0;
longint aw_alone = 0;  // clocks in a row with AWVALID high and WVALID low
bit aw_waiting = 0;

always @(posedge clk)
  if (rst_n !== 1'b1) begin
    aw_waiting = 0;
    aw_alone   = 0;
  end else begin
    if (awvalid === 1'b1 && !aw_waiting) aw_rises++;
    aw_waiting = awvalid === 1'b1 && awready !== 1'b1;
    if (wvalid === 1'b1 && wready === 1'b1 && wlast === 1'b1) w_lasts++;
    aw_alone = awvalid === 1'b1 && wvalid !== 1'b1 ? aw_alone + 1 : 0;
  end

// The write channels are reported just before the watchdog ends the run.
task automatic wait_end_or_report(input string what, input int rises_start, input int lasts_start);
  while (irq_rise <= start_edge && cycle < watchdog_limit - 3) @(posedge clk);
  if (irq_rise <= start_edge)
    $display(
        "%0s: %0s: no end by cycle %0d, AWVALID %0b AWREADY %0b WVALID %0b, AWVALID high and WVALID low for %0d clocks, %0d bursts started, %0d W bursts",
        test_name, what, cycle, awvalid, awready, wvalid, aw_alone, aw_rises - rises_start,
        w_lasts - lasts_start);
  wait_end();
endtask

// One job whose results go to a memory that raises AWREADY only with
// WVALID, run to its end or stopped in its first write burst.
task automatic test_aw_waits(input string name, input bit stop);
  match_job_t job;
  int slot = slot_of(job_number);
  int rises_start;
  int lasts_start;
  int rises_before;  // before the STOP's access phase
  int bursts;
  int results_low;
  longint stop_edge;
  int unsigned ticket;
  logic [31:0] value;
  bit error, ready_first;
  u_mem.aw_waits_for_w = 1;
  prepare_set(name, slot, job);
  bursts = skr_match_model_burst_count(slot);
  write_job(job);
  rises_start = aw_rises;
  lasts_start = w_lasts;
  start_job(job, slot);
  if (!stop) begin
    wait_end_or_report("job", rises_start, lasts_start);
    check_end(job, slot, OUTCOME_COMPLETE, int'(job.query_count), 0, "job");
  end else begin
    do begin
      @(posedge clk);
    end while (awvalid !== 1'b1);
    stop_edge = cycle + 4;
    ticket = skr_tb_apb::post(APB_TIMED, 1, REG_CTRL, 32'h1 << CTRL_STOP, 4'hF, int'(stop_edge));
    watchdog_limit = stop_edge + STOP_END_CLOCKS;
    wait (cycle >= stop_edge - 1);
    @(negedge clk);
    rises_before = aw_rises - rises_start;
    check(rises_before > w_lasts - lasts_start, "no write burst in progress at the STOP");
    wait_end_or_report("STOP in a write burst", rises_start, lasts_start);
    skr_tb_apb::collect(ticket, value, error, ready_first);
    check(!error, "PSLVERR on the STOP");
    // every burst whose AWVALID rose before the STOP is written
    results_low = rises_before >= bursts ? int'(job.query_count) :
        skr_match_model_burst_first(slot, rises_before);
    reg_read(REG_CNT_RESULTS, value);
    check(int'(value) >= results_low, $sformatf(
          "CNT_RESULTS %0d below the %0d results of the %0d bursts started before the STOP",
          value, results_low, rises_before));
    check_end(job, slot, OUTCOME_STOPPED, -1, 0, "STOP in a write burst");
  end
  u_check.close_job();
  $display("%0s: %0d of %0d bursts started, %0d W bursts", test_name, aw_rises - rises_start,
           bursts, w_lasts - lasts_start);
endtask

// A START while the last one is checked is ignored and flagged.
task automatic test_start_checking(input string name);
  match_job_t job;
  int slot = slot_of(job_number);
  int unsigned tickets[$];
  longint edge_now;
  prepare_set(name, slot, job);
  write_job(job);
  edge_now = cycle + 6;
  u_check.open_job(job, slot);
  watchdog_limit = edge_now + job_budget(job);
  job_number++;
  tickets.push_back(skr_tb_apb::post(
                    APB_TIMED, 1, REG_CTRL, 32'h1 << CTRL_START, 4'hF, int'(edge_now)));
  tickets.push_back(skr_tb_apb::post(
                    APB_TIMED, 1, REG_CTRL, 32'h1 << CTRL_START, 4'hF, int'(edge_now + 2)));
  start_edge = edge_now;
  wait_end();
  collect_writes(tickets);
  check_end(job, slot, OUTCOME_COMPLETE, int'(job.query_count), 32'h1 << ERR_START_BUSY,
            "START two clocks after the START");
  u_check.close_job();
endtask

// REQUESTS THAT MEET THE END OF A JOB
// The job runs once for its length, and again with a request at an edge
// counted from that end: a STOP or a W1C of INT_STATUS.DONE at the end
// itself, where the STOP is ignored and the bit stays set, or a STOP one
// or two clocks before it, which still stops the job.
task automatic test_meet_end(input string name, input string kind);
  match_job_t job;
  int slot = slot_of(job_number);
  longint length;
  int lead = 0;
  int unsigned tickets[$];
  logic [11:0] addr = kind == "w1c" ? REG_INT_STATUS : REG_CTRL;
  logic [31:0] data = kind == "w1c" ? 32'h1 << INT_DONE : 32'h1 << CTRL_STOP;
  string what;
  if (kind == "stop_minus1") lead = 1;
  if (kind == "stop_minus2") lead = 2;
  what = kind == "w1c" ? "W1C of INT_STATUS.DONE in the clock the job ends" :
      $sformatf("STOP %0d clocks before the job ends", lead);
  prepare_set(name, slot, job);
  for (int round = 0; round < 2; round++) begin
    prepare_again(job, slot);
    write_job(job);
    start_job(job, slot, 0, 1, replay_seed);
    if (round == 1)
      tickets.push_back(skr_tb_apb::post(
                        APB_TIMED, 1, addr, data, 4'hF, int'(start_edge + length - lead)));
    wait_end();
    collect_writes(tickets);
    if (round == 0) begin
      length = end_edge - start_edge;
      check_end(job, slot, OUTCOME_COMPLETE, int'(job.query_count), 0, "first run");
    end else if (lead == 0) begin
      check_equal(end_edge - start_edge, length, {what, ": end of the repeated run"});
      check_end(job, slot, OUTCOME_COMPLETE, int'(job.query_count), 0, what);
    end else begin
      // every result is out by then
      check_end(job, slot, OUTCOME_STOPPED, int'(job.query_count), 0, what);
    end
    u_check.close_job();
  end
endtask

// Every counter holds its value from the first clock after a job ends. The
// job runs again for each counter, which is read at that clock and later.
task automatic test_counters_at_end(input string name);
  match_job_t job;
  int slot = slot_of(job_number);
  longint length;
  int unsigned ticket;
  logic [31:0] early;
  logic [31:0] value;
  logic [11:0] addr;
  bit error, ready_first;
  prepare_set(name, slot, job);
  for (int round = 0; round <= NUM_COUNTERS; round++) begin
    addr = REG_CNT_RESULTS + 12'(4 * (round - 1));
    prepare_again(job, slot);
    write_job(job);
    start_job(job, slot, 0, 1, replay_seed);
    if (round > 0)
      ticket = skr_tb_apb::post(APB_TIMED, 0, addr, 0, 0, int'(start_edge + length + 1));
    wait_end();
    if (round > 0) begin
      check_equal(end_edge - start_edge, length, "end of the repeated run");
      skr_tb_apb::collect(ticket, early, error, ready_first);
      reg_read(addr, value);
      check_equal(early, value, $sformatf(
                  "counter 0x%03h in the first clock after the end and later", addr));
    end
    length = end_edge - start_edge;
    check_end(job, slot, OUTCOME_COMPLETE, int'(job.query_count), 0, "counters after the end");
    u_check.close_job();
  end
endtask

// A STOP while the START is checked ends the job with outcome 1 and no result.
task automatic test_stop_checking(input string name);
  match_job_t job;
  int slot = slot_of(job_number);
  int unsigned tickets[$];
  longint edge_now;
  prepare_set(name, slot, job);
  write_job(job);
  edge_now = cycle + 6;
  u_check.open_job(job, slot);
  watchdog_limit = edge_now + job_budget(job);
  job_number++;
  tickets.push_back(skr_tb_apb::post(
                    APB_TIMED, 1, REG_CTRL, 32'h1 << CTRL_START, 4'hF, int'(edge_now)));
  tickets.push_back(skr_tb_apb::post(
                    APB_TIMED, 1, REG_CTRL, 32'h1 << CTRL_STOP, 4'hF, int'(edge_now + 2)));
  start_edge = edge_now;
  wait_end();
  collect_writes(tickets);
  check_end(job, slot, OUTCOME_STOPPED, 0, 0, "STOP two clocks after the START");
  u_check.close_job();
  run_and_check(name);
endtask

// START WHILE BUSY AND STAGED WRITES DURING A JOB
// kind is "start" (ignored), "start_stop" (a stop alone) or "staged".
task automatic test_busy(input string name, input string kind);
  match_job_t job;
  match_job_t next;
  int slot = slot_of(job_number);
  int next_slot = slot_of(job_number + 1);
  prepare_set(name, slot, job);
  prepare_set("rand_q65_n257", next_slot, next);
  write_job(job);
  start_job(job, slot);
  wait (u_check.map_reads > 0);
  case (kind)
    "staged": write_job(next);
    "start_stop": apb_write(REG_CTRL, 32'h1 << CTRL_START | 32'h1 << CTRL_STOP);
    default: apb_write(REG_CTRL, 32'h1 << CTRL_START);
  endcase
  wait_end();
  case (kind)
    "staged":
    check_end(job, slot, OUTCOME_COMPLETE, int'(job.query_count), 0, "job with staged writes");
    "start_stop":
    check_end(job, slot, OUTCOME_STOPPED, -1, 0, "job with START and STOP in one write");
    default:
    check_end(job, slot, OUTCOME_COMPLETE, int'(job.query_count), 32'h1 << ERR_START_BUSY,
              "job with a START while busy");
  endcase
  u_check.close_job();
  if (kind == "staged") begin
    start_job(next, next_slot);
    wait_end();
    check_end(next, next_slot, OUTCOME_COMPLETE, int'(next.query_count), 0,
              "job of the registers staged during the last");
    u_check.close_job();
  end else begin
    run_and_check(name);
  end
endtask

// INTERRUPT
task automatic test_irq();
  match_job_t job;
  int slot;
  logic [31:0] value;
  apb_write(REG_INT_ENABLE, 0);
  slot = slot_of(job_number);
  prepare_set("rand_q9_n257", slot, job);
  write_job(job);
  start_job(job, slot);
  // no interrupt while nothing is enabled
  do begin
    repeat (50) @(posedge clk);
    reg_read(REG_STATUS, value);
    check_equal(irq, 0, "o_irq with INT_ENABLE 0");
  end while (value[STATUS_BUSY]);
  expect_reg(REG_INT_STATUS, 32'h1 << INT_DONE, '1, "INT_STATUS.DONE with INT_ENABLE 0");
  apb_write(REG_INT_ENABLE, 32'h1 << INT_ERROR);
  repeat (2) @(posedge clk);
  check_equal(irq, 0, "o_irq with only ERROR enabled");
  apb_write(REG_INT_ENABLE, 32'h1 << INT_DONE, 4'h2);
  repeat (2) @(posedge clk);
  check_equal(irq, 0, "o_irq after a write with the wrong byte lane");
  apb_write(REG_INT_ENABLE, 32'h1 << INT_DONE);
  repeat (2) @(posedge clk);
  check_equal(irq, 1, "o_irq once DONE is enabled");
  apb_write(REG_INT_STATUS, 32'h1 << INT_ERROR);
  expect_reg(REG_INT_STATUS, 32'h1 << INT_DONE, '1, "W1C of a clear bit");
  apb_write(REG_INT_STATUS, 32'h1 << INT_DONE, 4'h2);
  expect_reg(REG_INT_STATUS, 32'h1 << INT_DONE, '1, "W1C on the wrong byte lane");
  apb_write(REG_INT_STATUS, 32'h1 << INT_DONE);
  expect_reg(REG_INT_STATUS, 0, '1, "INT_STATUS after W1C");
  repeat (2) @(posedge clk);
  check_equal(irq, 0, "o_irq after W1C");
  end_edge = 0;
  u_check.close_job();
  apb_write(REG_INT_ENABLE, IRQ_ALL);
  run_and_check("rand_q9_n257");
endtask

// PERFORMANCE
// Reduced jobs at a mean read latency of 64 clocks. The busy fraction is
// that of the array over the runs, the rest is what a pass costs outside them.
task automatic test_perf(input string name, input string label);
  match_job_t job;
  int slot;
  logic [31:0] beats, runs, busy, passes;
  string fraction;
  string outside;
  set_traffic("perf");
  run_set(name, job, slot);
  reg_read(REG_CNT_ARRAY_BEATS, beats);
  reg_read(REG_CNT_RUN_CLOCKS, runs);
  reg_read(REG_CNT_BUSY_CLOCKS, busy);
  reg_read(REG_CNT_PASSES, passes);
  check_end(job, slot, OUTCOME_COMPLETE, int'(job.query_count), 0, label);
  u_check.close_job();
  check(runs > 0 && passes > 0, "perf: no run clocks");
  fraction = $sformatf("busy fraction %0.4f (%0d beats in %0d run clocks)",
                       real'(beats) / real'(runs), beats, runs);
  outside = $sformatf(
      "%0.0f clocks per pass outside the runs, mean read latency %0.1f",
      real'(busy - runs) / real'(passes),
      u_mem.mean_read_latency()
  );
  $display("perf-match %0s: %0d queries, %0d entries, %0d passes, %0s, %0s", label,
           job.query_count, job.map_count, passes, fraction, outside);
endtask

`include "skr_match_tb_reset_tests.svh"

// MAIN
initial begin
  string sets;
  string phase;
  string where;
  string which;
  string perf_label;
  int code;
  int pass;
  int jobs;
  sets = "rand_q9_n257";
  phase = "run";
  where = "map";
  which = "middle";
  perf_label = "U=8";
  code = 0;
  pass = 0;
  jobs = 4;
  void'($value$plusargs("TEST=%s", test_name));
  skr_tb_log::test_name = test_name;
  void'($value$plusargs("SEED=%d", seed));
  void'($value$plusargs("SETS_DIR=%s", sets_dir));
  void'($value$plusargs("SETS=%s", sets));
  void'($value$plusargs("TRAFFIC=%s", traffic_name));
  void'($value$plusargs("PHASE=%s", phase));
  void'($value$plusargs("WHERE=%s", where));
  void'($value$plusargs("WHICH=%s", which));
  void'($value$plusargs("CODE=%d", code));
  void'($value$plusargs("PASS=%d", pass));
  void'($value$plusargs("JOBS=%d", jobs));
  void'($value$plusargs("LABEL=%s", perf_label));
  set_traffic(traffic_name);
  u_mem.rand_state = seed_state(seed, 1);
  test_rand = seed_state(seed, 2);
  apb_rand = seed_state(seed, 3);
  $display("%0s: seed %0d, traffic %0s, NUM_PE %0d, NUM_SLOTS %0d, sets %0s", test_name, seed,
           traffic_name, NUM_PE, NUM_SLOTS, sets);

  skr_mem_clear();
  begin
    logic [31:0] data;
    bit error, ready_first;
    apb_request(APB_RESET, 0, 0, 0, 0, 5, data, error, ready_first);
  end
  if (test_name != "regs" && test_name != "irq") apb_write(REG_INT_ENABLE, IRQ_ALL);

  case (test_name)
    "regs": test_regs();
    "sets": test_sets(sets);
    "refuse": test_refuse(code, sets);
    "read_error": test_read_error(sets, where, pass);
    "write_error": test_write_error(sets, which);
    "stop": test_stop(sets, phase);
    "end_start": test_end_start(sets);
    "reset": test_reset(sets, phase);
    "reset_busy": test_reset_busy(sets);
    "start_busy": test_busy(sets, "start");
    "start_stop": test_busy(sets, "start_stop");
    "staged": test_busy(sets, "staged");
    "irq": test_irq();
    "meet_end": test_meet_end(sets, which);
    "stop_checking": test_stop_checking(sets);
    "start_checking": test_start_checking(sets);
    "counters_at_end": test_counters_at_end(sets);
    "stop_with_error": test_stop_with_error(sets);
    "random": test_random(jobs);
    "random_upsets": test_random_upsets(jobs);
    "perf": test_perf(sets, perf_label);
    "aw_waits": test_aw_waits(sets, which == "stop");
    default: check(0, {"unknown test ", test_name});
  endcase
  repeat (20) @(posedge clk);
  finish_run();
end
