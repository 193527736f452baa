`include "skr_tb_bfm.svh"

// FRAME SET-UP
localparam longint IN_ADDR = 40'h12_3450_0000;
localparam longint RING_ADDR = 40'h3A_0000_0F40;  // record 1 crosses a 4 KB boundary
localparam longint BASE_ADDR = 40'h50_0000_0000;
localparam longint STAGE_ADDR = 40'h66_0000_0FA0;  // record 0 crosses a 4 KB boundary
localparam int STAGE_CAPACITY = 16384;

string cases_dir = "dv/tests/cases";
bit full_records = 0;
logic [31:0] staged_regs[int];
int frame_w = 0;
int frame_h = 0;
int frame_octaves = 1;
int frame_stripe = 64;
bit frame_fmt10 = 0;
longint base_addr[1:3];
int base_pitch[1:3];
int stage_records = STAGE_CAPACITY;  // STAGE_SIZE of the next program_frame
bit start_held = 0;  // a held start begins when the running frame ends
longint start_cycle = 0;
longint done_cycle = 0;

task automatic write_staged(input logic [11:0] addr, input logic [31:0] data);
  reg_write(addr, data);
  staged_regs[int'(addr)] = data;
endtask

function automatic int scene_width(string path, output int height, output int maxval);
  int file = $fopen(path, "rb");
  int width = -1;
  height = -1;
  maxval = -1;
  if (file == 0) return -1;
  if ($fscanf(file, "P5 %d %d %d", width, height, maxval) != 3) width = -1;
  $fclose(file);
  return width;
endfunction

// Loads a scene and fills the ignored upper bits of 10-bit pixels.
task automatic load_scene(input string name, input bit fmt10, output int width, output int height,
                          output int pitch);
  string path = {cases_dir, "/", name, ".pgm"};
  int maxval;
  int loaded;
  width = scene_width(path, height, maxval);
  check(width > 0, {"cannot read the header of ", path});
  if (width <= 0) finish_run();
  pitch  = ((width * (fmt10 ? 2 : 1) + 15) / 16) * 16 + 48;
  loaded = skr_mem_load_pgm(path, IN_ADDR, pitch, int'(fmt10));
  check(loaded == (width | height << 16), {"skr_mem_load_pgm failed on ", path});
  if (fmt10)
    for (int y = 0; y < height; y++)
      for (int x = 0; x < width; x++) begin
        longint addr = IN_ADDR + longint'(y) * pitch + 2 * x + 1;
        skr_mem_write_byte(addr, skr_mem_read_byte(addr) | ((x * 7 + y * 13) % 64) << 2);
      end
endtask

// Programs a frame and returns the expected record count.
task automatic program_frame(input string scene, input string settings, input bit fmt10,
                             input int stripe, input int crop_w, input int octaves,
                             input int ring_records, output int count);
  int width, height, pitch, code;

  load_scene(scene, fmt10, width, height, pitch);
  frame_w = crop_w > 0 ? crop_w : width;
  frame_h = height;
  frame_fmt10 = fmt10;
  frame_stripe = stripe;
  settings_file({cases_dir, "/", settings, ".set"});
  if (octaves > 0) write_staged(REG_OCTAVES, octaves);
  frame_octaves = staged_regs.exists(int'(REG_OCTAVES)) ? int'(staged_regs[int'(REG_OCTAVES)]) : 1;

  write_staged(REG_IN_ADDR_LO, IN_ADDR[31:0]);
  write_staged(REG_IN_ADDR_HI, 32'(IN_ADDR[39:32]));
  write_staged(REG_IN_PITCH, pitch);
  write_staged(REG_FRAME_SIZE, frame_w | frame_h << 16);
  write_staged(REG_FORMAT, fmt10);
  write_staged(REG_STRIPE_W, stripe);
  for (int octave = 1; octave <= 3; octave++) begin
    base_addr[octave]  = BASE_ADDR + longint'(octave) * 40'h100_0000;
    base_pitch[octave] = ((2 * (frame_w >> octave) + 15) / 16) * 16 + 32;
    write_staged(12'(REG_BASE1_ADDR_LO + 16 * (octave - 1)), base_addr[octave][31:0]);
    write_staged(12'(REG_BASE1_ADDR_HI + 16 * (octave - 1)), 32'(base_addr[octave][39:32]));
    write_staged(12'(REG_BASE1_PITCH + 16 * (octave - 1)), base_pitch[octave]);
  end

  set_stage(STAGE_ADDR, stage_records);

  // A ring sized to the frame needs the model's count first.
  set_ring(RING_ADDR, ring_records > 0 ? ring_records : 65535);
  skr_model_set_candidate_records(full_records ? 0 : 1);
  code = skr_model_run(int'(DESC_EN), int'(BUDGET_EN));
  check_equal(code, 0, "model configuration code");
  count = skr_model_record_count();
  if (ring_records <= 0) begin
    ring_records = count + 1 < 2 ? 2 : count + 1;
    set_ring(RING_ADDR, ring_records);
  end
  $display("%0s: %0s %0dx%0d %0s, %0d octave(s), stripe %0d, ring %0d, %0d expected records",
           test_name, scene, frame_w, frame_h, fmt10 ? "10-bit" : "8-bit", frame_octaves, stripe,
           ring_records, count);
endtask

task automatic set_ring(input longint base, input int records);
  write_staged(REG_RING_BASE_LO, base[31:0]);
  write_staged(REG_RING_BASE_HI, 32'(base[39:32]));
  write_staged(REG_RING_SIZE, records);
endtask

task automatic set_stage(input longint base, input int records);
  write_staged(REG_STAGE_BASE_LO, base[31:0]);
  write_staged(REG_STAGE_BASE_HI, 32'(base[39:32]));
  write_staged(REG_STAGE_SIZE, records);
endtask

function automatic longint staged_addr(int offset_lo);
  return {staged_regs[offset_lo+4][7:0], staged_regs[offset_lo]};
endfunction

// The checker takes its windows from the staged registers.
function automatic void arm_checker();
  int size = int'(staged_regs[int'(REG_STAGE_SIZE)][15:0]);
  u_check.windows_on = 1;
  u_check.ring_base = ring_base;
  u_check.ring_size = ring_size;
  u_check.stage_base = staged_addr(int'(REG_STAGE_BASE_LO));
  u_check.stage_records = size < STAGE_CAPACITY ? size : STAGE_CAPACITY;
  u_check.in_addr = staged_addr(int'(REG_IN_ADDR_LO));
  u_check.in_pitch = staged_regs[int'(REG_IN_PITCH)];
  u_check.in_bytes = frame_fmt10 ? 2 : 1;
  u_check.pass = 0;
  u_check.merging = 0;
  u_check.ring_written = 0;
  u_check.record_bytes = RECORD_BYTES;
  u_check.octaves = frame_octaves;
  u_check.frame_w = frame_w;
  u_check.frame_h = frame_h;
  for (int octave = 1; octave <= 3; octave++) begin
    u_check.base_addr[octave]  = base_addr[octave];
    u_check.base_pitch[octave] = base_pitch[octave];
  end
endfunction

function automatic void take_staged_ring();
  longint base = {staged_regs[int'(REG_RING_BASE_HI)][7:0], staged_regs[int'(REG_RING_BASE_LO)]};
  int size = int'(staged_regs[int'(REG_RING_SIZE)][15:0]);
  if (base != ring_base || size != ring_size) host_read = 0;
  ring_base = base;
  ring_size = size;
endfunction

// Requests a frame that will run.
task automatic start_frame();
  take_staged_ring();
  arm_checker();
  u_mem.restart_counts();
  apb_write(REG_INT_STATUS, IRQ_DONE);
  axi_quiet   = 0;
  start_cycle = u_mem.cycle;
  apb_write(REG_CTRL, 1 << CTRL_START);
endtask

// Pixel pairs through the filter bank for the programmed frame.
function automatic longint front_pairs();
  longint pairs = 0;
  for (int octave = 0; octave < frame_octaves; octave++) begin
    int width = frame_w >> octave;
    for (int x0 = 0; x0 < width; x0 += frame_stripe) begin
      int stripe = width - x0 < frame_stripe ? width - x0 : frame_stripe;
      pairs += longint'((stripe + 2 * HALO) / 2) * ((frame_h >> octave) + 2 * FILTER_REACH);
    end
  end
  return pairs;
endfunction

// Octaves in which a stripe gives every row an odd number of pixel pairs, as a mask.
function automatic int odd_pair_octaves();
  int octaves = 0;
  for (int octave = 0; octave < frame_octaves; octave++) begin
    int width = frame_w >> octave;
    for (int x0 = 0; x0 < width; x0 += frame_stripe) begin
      int stripe = width - x0 < frame_stripe ? width - x0 : frame_stripe;
      if ((stripe + 2 * HALO) / 2 % 2 == 1) octaves |= 1 << octave;
    end
  end
  return octaves;
endfunction

// Waits for DONE, which must be the only enabled interrupt. A frame that
// takes ten clocks a pixel pair is taken as hung.
task automatic wait_done(input string what, input int clocks = 0);
  longint limit = cycle + (clocks > 0 ? clocks : 10 * front_pairs() + 50_000);
  while (irq !== 1'b1 && cycle < limit) @(posedge clk);
  if (irq !== 1'b1) begin
    logic [31:0] status, int_status, errors, write_index;
    reg_read(REG_STATUS, status);
    reg_read(REG_INT_STATUS, int_status);
    reg_read(REG_ERR_INFO, errors);
    reg_read(REG_RING_WR, write_index);
    check(0, $sformatf(
          {
            "%0s: no DONE within %0d clocks, %0d read and %0d write bursts, ",
            "%0d transfers open, STATUS 0x%08h, INT_STATUS 0x%08h, ERR_INFO 0x%08h, ",
            "RING_WR %0d"
          },
          what,
          limit - start_cycle,
          u_mem.read_bursts,
          u_mem.write_bursts,
          u_mem.outstanding(),
          status,
          int_status,
          errors,
          write_index
          ));
    finish_run();
  end
  done_cycle = u_mem.cycle;
  if (!start_held) begin
    axi_quiet = 1;
    check(u_mem.outstanding() == 0, $sformatf(
          "%0s: DONE with %0d AXI transfers still open", what, u_mem.outstanding()));
    check(u_check.address_queue.size() == 0, {what, ": DONE with a write burst short of beats"});
  end
endtask

// Waits for the frame's read traffic to reach a burst count.
task automatic wait_reads(input int bursts);
  longint limit = cycle + 100 * bursts + 20_000;
  while (u_mem.read_bursts < bursts && cycle < limit) @(posedge clk);
  if (u_mem.read_bursts < bursts) begin
    check(0, $sformatf("no %0d read bursts within %0d clocks", bursts, limit - start_cycle));
    finish_run();
  end
endtask

task automatic clear_interrupts();
  apb_write(REG_INT_STATUS, '1);
  apb_write(REG_ERR_INFO, '1);
endtask

// COUNTERS
logic [31:0] last_counters[int];  // as check_counters read them

task automatic check_counters(input bit stopped);
  logic [31:0] value[int];
  logic [31:0] data;
  longint lowest, highest;
  int known = 0;
  for (
      int offset = int'(REG_CNT_CANDIDATES); offset <= int'(REG_CNT_MERGE_CYCLES); offset += 4
  ) begin
    reg_read(12'(offset), data);
    value[offset] = data;
    if (skr_model_counter_known(offset) != 0) known++;
    if (!stopped && skr_model_counter_known(offset) != 0)
      check_equal(data, 32'(skr_model_counter(offset)), $sformatf("counter 0x%03h", offset));
  end
  check(known == NUM_COUNTERS - 4, $sformatf("the model predicts %0d counters", known));
  last_counters = value;

  if (!stopped && full_records)
    check_equal(value[int'(REG_CNT_CANDIDATES)],
                value[int'(REG_CNT_ACCEPTED)] + value[int'(REG_CNT_REJ_CONTRAST)] +
                value[int'(REG_CNT_REJ_EDGE)] + value[int'(REG_CNT_REJ_SINGULAR)] +
                value[int'(REG_CNT_REJ_UNSTABLE)],
                "candidate identity");
  if (!stopped && !full_records)
    check_equal(value[int'(REG_CNT_RECORD_JOBS)], value[int'(REG_CNT_CANDIDATES)],
                "CNT_RECORD_JOBS against CNT_CANDIDATES with candidate records");
  if (!stopped) check_equal(value[int'(REG_CNT_DROP_KP_STOP)], 0, "CNT_DROP_KP_STOP unstopped");

  // These two hold for a stopped frame too.
  if (full_records)
    check_equal(value[int'(REG_CNT_ACCEPTED)],
                value[int'(REG_CNT_ORIENTED)] + value[int'(REG_CNT_DROP_TILE_CAP)] +
                value[int'(REG_CNT_DROP_BUDGET)] + value[int'(REG_CNT_DROP_NO_PEAK)] +
                value[int'(REG_CNT_DROP_KP_STOP)],
                "accepted identity");
  check_equal(value[int'(REG_CNT_RECORD_JOBS)],
              value[int'(REG_CNT_RECORDS)] + value[int'(REG_CNT_DROP_RING_FULL)] +
                value[int'(REG_CNT_DROP_STAGE)] + value[int'(REG_CNT_DROP_ERROR)],
              "record identity");

  // The frame begins after the START write and ends before DONE is seen.
  lowest  = u_mem.first_ar_cycle >= 0 ? done_cycle - u_mem.first_ar_cycle - 4 : 0;
  highest = done_cycle - start_cycle + 2;
  check(
      longint'(value[int'(REG_CNT_CYCLES)]) >= lowest &&
        longint'(value[int'(REG_CNT_CYCLES)]) <= highest,
      $sformatf("CNT_CYCLES %0d outside [%0d, %0d]", value[int'(REG_CNT_CYCLES)], lowest, highest));
  check(value[int'(REG_CNT_FRONT_CYCLES)] <= value[int'(REG_CNT_CYCLES)],
        "CNT_FRONT_CYCLES above CNT_CYCLES");
  check(
      stopped || value[int'(REG_CNT_FRONT_CYCLES)] + frame_octaves >=
        value[int'(REG_CNT_FRONT_PAIRS)],
      $sformatf(
      "CNT_FRONT_PAIRS %0d above one a clock over CNT_FRONT_CYCLES %0d",
      value[int'(REG_CNT_FRONT_PAIRS)],
      value[int'(REG_CNT_FRONT_CYCLES)]
      ));
  check(value[int'(REG_CNT_KP_CYCLES)] <= value[int'(REG_CNT_CYCLES)],
        "CNT_KP_CYCLES above CNT_CYCLES");
endtask

// FRAME-END COPIES
localparam int COPY_OFFSET = 'h80;  // LAST_CNT_<name> against CNT_<name>

typedef logic [31:0] counter_set_t[NUM_COUNTERS];  // by counter index

task automatic read_counter_set(input int first, output counter_set_t values);
  for (int index = 0; index < NUM_COUNTERS; index++)
    reg_read(12'(first + 4 * index), values[index]);
endtask

task automatic read_copies(output counter_set_t values);
  read_counter_set(int'(REG_CNT_CANDIDATES) + COPY_OFFSET, values);
endtask

function automatic void take_model_copies(output counter_set_t values);
  for (int index = 0; index < NUM_COUNTERS; index++)
    values[index] = skr_model_last_counter(int'(REG_CNT_CANDIDATES) + COPY_OFFSET + 4 * index);
endfunction

function automatic int counter_index(logic [11:0] offset);
  return (int'(offset) - int'(REG_CNT_CANDIDATES)) / 4;
endfunction

function automatic bit counter_known(int index);
  return skr_model_counter_known(int'(REG_CNT_CANDIDATES) + 4 * index) != 0;
endfunction

// With every_counter clear, the clock counters that the model does not
// predict are skipped.
function automatic void compare_counter_sets(counter_set_t seen, counter_set_t expected,
                                             bit every_counter, string what);
  for (int index = 0; index < NUM_COUNTERS; index++)
    if (every_counter || counter_known(index))
      check_equal(seen[index], expected[index], $sformatf(
                  "%0s: 0x%03h", what, int'(REG_CNT_CANDIDATES) + 4 * index));
endfunction

// Octave bases in memory against the model.
task automatic check_bases();
  int mismatches = 0;
  for (int octave = 1; octave < frame_octaves; octave++)
    for (int y = 0; y < (frame_h >> octave); y++)
      for (int x = 0; x < (frame_w >> octave); x++) begin
        longint addr = base_addr[octave] + longint'(y) * base_pitch[octave] + 2 * x;
        int seen = skr_mem_read_byte(addr) | skr_mem_read_byte(addr + 1) << 8;
        int expected = skr_model_base(octave, x, y);
        if (seen != expected) begin
          mismatches++;
          if (mismatches <= 5)
            check(0, $sformatf(
                  "base of octave %0d at (%0d, %0d): seen 0x%04h, expected 0x%04h",
                  octave,
                  x,
                  y,
                  seen,
                  expected
                  ));
        end
      end
  check(mismatches == 0, $sformatf("%0d base pixels differ from the model", mismatches));
endtask

// End of a frame that ran to completion.
task automatic check_clean_end(input int total_records);
  logic [31:0] data;
  host_drain();
  $display(
      "%0s: %0d ring bursts (%0d records split at 4 KB), %0d base bursts, %0d reads outstanding at most",
      test_name, u_check.ring_bursts, u_check.split_records, u_check.base_bursts,
      u_check.most_reads_outstanding);
  check_equal(records_taken, total_records, "records taken by the host");
  check_equal(expected_taken, total_records, "records matched in order");
  expect_reg(REG_STATUS, 0, 32'h0000_000F, "STATUS idle");
  expect_reg(REG_INT_STATUS, IRQ_DONE | (stage_full_expected ? IRQ_ERROR : 0), '1, "INT_STATUS");
  expect_reg(REG_ERR_INFO, stage_full_expected ? 1 << ERR_STAGE_FULL : 0, '1, "ERR_INFO");
  expect_reg(REG_RING_WR, host_read, '1, "RING_WR");
  expect_reg(REG_RING_RD, host_read, '1, "RING_RD");
  check_counters(0);
  check_bases();
endtask

// TRAFFIC PROFILES
function automatic void set_traffic(string name);
  case (name)
    "calm":
    u_mem.traffic = '{ready_percent: 100, latency_min: 2, latency_max: 6, gap_percent: 0};
    "harsh":
    u_mem.traffic = '{ready_percent: 35, latency_min: 1, latency_max: 90, gap_percent: 50};
    "perf":
    u_mem.traffic = '{ready_percent: 100, latency_min: 12, latency_max: 40, gap_percent: 0};
    // no random choice at all, so two frames of one scene keep the same timing
    "steady":
    u_mem.traffic = '{ready_percent: 100, latency_min: 4, latency_max: 4, gap_percent: 0};
    default:
    u_mem.traffic = '{ready_percent: 70, latency_min: 1, latency_max: 30, gap_percent: 20};
  endcase
endfunction

// RESET
task automatic reset_engine(input int clocks);
  logic [31:0] data;
  bit error, ready_first;
  axi_quiet = 1;
  apb_request(APB_RESET, 0, 0, 0, 0, clocks, data, error, ready_first);
  host_read = 0;
  ring_base = 0;
  ring_size = 0;
  staged_regs.delete();
  skr_model_reset();
endtask

// TESTS
task automatic test_frame();
  string scene = "checker_64x64", settings = "one_octave";
  int fmt10 = 0, stripe = 64, crop = 0, octaves = 0, ring = 0, count;
  int odd_octave = -1;
  void'($value$plusargs("SCENE=%s", scene));
  void'($value$plusargs("SETTINGS=%s", settings));
  void'($value$plusargs("FMT10=%d", fmt10));
  void'($value$plusargs("STRIPE=%d", stripe));
  void'($value$plusargs("CROP_W=%d", crop));
  void'($value$plusargs("OCTAVES=%d", octaves));
  void'($value$plusargs("RING=%d", ring));
  void'($value$plusargs("ODD_PAIRS=%d", odd_octave));
  skips_allowed = $test$plusargs("RING_MAY_FILL");

  program_frame(scene, settings, fmt10[0], stripe, crop, octaves, ring, count);
  if (odd_octave >= 0)
    check_equal(odd_pair_octaves(), 1 << odd_octave, "octaves with odd pair counts per row");
  if (skips_allowed) apb_write(REG_RING_WATERMARK, 2);
  expect_model_records();
  apb_write(REG_INT_ENABLE, IRQ_DONE);
  start_frame();
  host_on = 1;
  wait_done("frame");

  if (!skips_allowed) begin
    check_clean_end(count);
  end else begin
    logic [31:0] records, dropped;
    host_drain();
    reg_read(REG_CNT_RECORDS, records);
    reg_read(REG_CNT_DROP_RING_FULL, dropped);
    check_equal(records, records_taken, "CNT_RECORDS against the records taken");
    check_equal(records + dropped, count, "records and ring-full drops against the model");
    check(records_skipped <= int'(dropped), "records missing beyond the ring-full drops");
    check(most_fill > 2, "the host saw the ring fill above the watermark");
    expect_reg(REG_INT_STATUS, IRQ_DONE | 1 << INT_WATERMARK, '1, "INT_STATUS with WATERMARK");
    $display("%0s: %0d records taken, %0d dropped for a full ring", test_name, records_taken,
             dropped);
  end
endtask

task automatic test_perf();
  logic [31:0] pairs, front_cycles;
  longint geometry_pairs = 0;
  real counter_rate, traffic_rate;
  int count;
  set_traffic("perf");
  program_frame("cloud_1024x256", "one_octave", 0, 512, 0, 1, 0, count);
  expect_model_records();
  apb_write(REG_INT_ENABLE, IRQ_DONE);
  start_frame();
  host_on = 1;
  wait_done("perf frame");
  check_clean_end(count);

  for (int x0 = 0; x0 < frame_w; x0 += frame_stripe) begin
    int width = frame_w - x0 < frame_stripe ? frame_w - x0 : frame_stripe;
    geometry_pairs += longint'((width + 2 * HALO) / 2) * (frame_h + 2 * FILTER_REACH);
  end
  reg_read(REG_CNT_FRONT_PAIRS, pairs);
  reg_read(REG_CNT_FRONT_CYCLES, front_cycles);
  counter_rate = front_cycles == 0 ? 0.0 : 2.0 * pairs / front_cycles;
  traffic_rate = 2.0 * geometry_pairs / (u_mem.last_r_cycle - u_mem.first_ar_cycle + 1);
  $display(
      "perf-front: 2 CNT_FRONT_PAIRS / CNT_FRONT_CYCLES = 2 * %0d / %0d = %.3f pixels per clock",
      pairs, front_cycles, counter_rate);
  $display(
      "perf-front: %0d pairs over %0d clocks from the first AR to the last R = %.3f pixels per clock",
      geometry_pairs, u_mem.last_r_cycle - u_mem.first_ar_cycle + 1, traffic_rate);
  $display("perf-front: %0d R beats in that window, %.3f bytes per clock", u_mem.read_beats,
           16.0 * u_mem.read_beats / (u_mem.last_r_cycle - u_mem.first_ar_cycle + 1));
  check(counter_rate >= 1.9, $sformatf("counter throughput %.3f below 1.9", counter_rate));
  check(traffic_rate >= 1.9, $sformatf("AR/R throughput %.3f below 1.9", traffic_rate));
endtask

// Register file, configuration checks and the first frame.
task automatic test_regs();
  logic [31:0] data;
  int unsigned build = skr_model_build(int'(DESC_EN), int'(BUDGET_EN));
  int count;
  int unmapped[] = '{
      'h01C,
      'h02C,
      'h030,
      'h03C,
      'h08C,
      'h09C,
      'h0AC,
      'h0B0,
      'h0FC,
      'h154,
      'h158,
      'h17C,
      'h1D4,
      'h1FC,
      'h200,
      'h3FC,
      'h580,
      'h5FC,
      'h780,
      'h800,
      'hFFC
  };
  int read_only[] = '{'h000, 'h004, 'h00C, 'h024, 'h100, 'h134, 'h144, 'h148, 'h14C, 'h150};

  // reset values
  expect_reg(REG_ID, ID_VALUE, '1, "ID");
  expect_reg(REG_BUILD, build, '1, "BUILD");
  expect_reg(REG_CTRL, 0, '1, "CTRL");
  expect_reg(REG_STATUS, 0, '1, "STATUS");
  expect_reg(REG_INT_ENABLE, 0, '1, "INT_ENABLE");
  expect_reg(REG_INT_STATUS, 0, '1, "INT_STATUS");
  expect_reg(REG_ERR_INFO, 0, '1, "ERR_INFO");
  expect_reg(REG_RING_RD, 0, '1, "RING_RD");
  expect_reg(REG_RING_WR, 0, '1, "RING_WR");
  expect_reg(REG_RING_WATERMARK, 32'hFFFF, '1, "RING_WATERMARK");
  for (int offset = 'h040; offset <= 'h07C; offset += 4) expect_reg(12'(offset), 0, '1, "staged");
  for (int offset = 'h080; offset <= 'h0A8; offset += 4)
    if (offset % 16 != 12) expect_reg(12'(offset), 0, '1, "base");
  for (int offset = 'h100; offset <= 'h150; offset += 4) expect_reg(12'(offset), 0, '1, "counter");
  for (int offset = 'h180; offset <= 'h1D0; offset += 4)
    expect_reg(12'(offset), skr_model_last_counter(offset), '1, "frame-end copy");
  for (int bank = 0; bank < 2; bank++)
    for (int scale = 0; scale < 6; scale++)
      for (int tap = 0; tap < 16; tap++)
        expect_reg(12'('h400 + 'h200 * bank + 'h40 * scale + 4 * tap), 0, '1, "COEF");

  // every address against the model's map
  for (int offset = 0; offset < 'h1000; offset += 4) begin
    bit mapped = skr_model_mapped(offset) != 0;
    apb_read(12'(offset), data, !mapped);
    if (!mapped) check_equal(data, 0, $sformatf("read of unmapped 0x%03h", offset));
  end
  check(skr_model_mapped('h180) != 0 && skr_model_mapped('h1D0) != 0,
        "the model maps the frame-end copies");

  // unmapped addresses
  foreach (unmapped[index]) begin
    check(skr_model_mapped(unmapped[index]) == 0, $sformatf(
          "the model maps 0x%03h", unmapped[index]));
    apb_read(12'(unmapped[index]), data, 1);
    check_equal(data, 0, $sformatf("read of unmapped 0x%03h", unmapped[index]));
    apb_write(12'(unmapped[index]), '1, 4'hF, 1);
  end
  expect_reg(12'h088, 0, '1, "next to unmapped writes");
  expect_reg(12'h098, 0, '1, "next to unmapped writes");
  expect_reg(12'h070, 0, '1, "next to unmapped writes");
  expect_reg(12'h07C, 0, '1, "next to unmapped writes");
  expect_reg(12'h150, 0, '1, "next to unmapped writes");
  expect_reg(12'h001, ID_VALUE, '1, "ID with address bits 1:0 set");
  expect_reg(12'h007, build, '1, "BUILD with address bits 1:0 set");

  // read-only registers
  foreach (read_only[index]) apb_write(12'(read_only[index]), '1);
  expect_reg(REG_ID, ID_VALUE, '1, "ID after a write");
  expect_reg(REG_BUILD, build, '1, "BUILD after a write");
  expect_reg(REG_STATUS, 0, '1, "STATUS after a write");
  expect_reg(REG_RING_WR, 0, '1, "RING_WR after a write");
  expect_reg(REG_CNT_CANDIDATES, 0, '1, "counter after a write");
  expect_reg(REG_CNT_RECORDS, 0, '1, "counter after a write");
  expect_reg(REG_CNT_KP_CYCLES, 0, '1, "counter after a write");
  expect_reg(REG_CNT_DROP_STAGE, 0, '1, "counter after a write");
  expect_reg(REG_CNT_DROP_KP_STOP, 0, '1, "counter after a write");
  expect_reg(REG_CNT_MERGE_CYCLES, 0, '1, "counter after a write");
  for (int offset = 'h180; offset <= 'h1D0; offset += 4) reg_write(12'(offset), '1);
  for (int offset = 'h180; offset <= 'h1D0; offset += 4)
    expect_reg(12'(offset), skr_model_last_counter(offset), '1, "frame-end copy after a write");

  // field widths
  begin
    int fields[][2] = '{
        '{'h010, 'h7},
        '{'h028, 'hFFFF},
        '{'h040, 'hFFFF_FFFF},
        '{'h044, 'hFF},
        '{'h048, 'hFF_FFFF},
        '{'h04C, 'h0FFF_0FFF},
        '{'h054, 'h7},
        '{'h058, 'h3FF},
        '{'h05C, 'hFFFF},
        '{'h060, 'hFF},
        '{'h064, 'hF},
        '{'h068, 'hFFFF_FFFF},
        '{'h06C, 'hFF},
        '{'h070, 'hFFFF},
        '{'h074, 'hFFFF_FFFF},
        '{'h078, 'hFF},
        '{'h07C, 'hFFFF},
        '{'h080, 'hFFFF_FFFF},
        '{'h084, 'hFF},
        '{'h088, 'hFF_FFFF},
        '{'h0A0, 'hFFFF_FFFF},
        '{'h0A4, 'hFF},
        '{'h0A8, 'hFF_FFFF},
        '{'h400, 'h1_FFFF},
        '{'h404, 'hFFFF},
        '{'h600, 'h1_FFFF},
        '{'h77C, 'hFFFF}
    };
    foreach (fields[index]) begin
      for (int lane = 0; lane < 4; lane++) begin
        apb_write(12'(fields[index][0]), '1);
        apb_write(12'(fields[index][0]), 0, 4'(1 << lane));
        expect_reg(12'(fields[index][0]), fields[index][1] & ~(32'hFF << (8 * lane)), '1, $sformatf(
                   "byte lane %0d cleared alone", lane));
      end
      apb_write(12'(fields[index][0]), '1);
      expect_reg(12'(fields[index][0]), fields[index][1], '1, "all ones");
      apb_write(12'(fields[index][0]), 0);
      expect_reg(12'(fields[index][0]), 0, '1, "zero");
    end
    apb_write(REG_FORMAT, 1);
    expect_reg(REG_FORMAT, 1, 32'h1, "FORMAT bit 0");
    apb_write(REG_FORMAT, 0);
    apb_write(REG_RING_WATERMARK, 32'hFFFF);
  end

  // byte strobes
  apb_write(REG_IN_ADDR_LO, 0);
  apb_write(REG_IN_ADDR_LO, 32'hA1B2_C3D4, 4'b0101);
  expect_reg(REG_IN_ADDR_LO, 32'h00B2_00D4, '1, "strobes 0101");
  apb_write(REG_IN_ADDR_LO, 32'h1122_3344, 4'b1010);
  expect_reg(REG_IN_ADDR_LO, 32'h11B2_33D4, '1, "strobes 1010");
  apb_write(REG_IN_ADDR_LO, 32'hFFFF_FFFF, 4'b0000);
  expect_reg(REG_IN_ADDR_LO, 32'h11B2_33D4, '1, "strobes 0000");
  apb_write(REG_IN_ADDR_LO, 0);
  apb_write(REG_CONTRAST, 32'hFFFF_FFFF, 4'b0010);
  expect_reg(REG_CONTRAST, 32'hFF00, '1, "CONTRAST strobe 0010");
  apb_write(REG_CONTRAST, 0);
  apb_write(REG_COEF, 32'hFFFF_FFFF, 4'b0100);
  expect_reg(REG_COEF, 32'h1_0000, '1, "COEF c0 bit 16 by strobe 0100");
  apb_write(REG_COEF, 0);
  apb_write(REG_RING_WATERMARK, 32'h0000_1234, 4'b0001);
  expect_reg(REG_RING_WATERMARK, 32'hFF34, '1, "RING_WATERMARK strobe 0001");
  apb_write(REG_RING_WATERMARK, 32'hFFFF);

  // read index range, W1C and the live enable
  apb_write(REG_RING_RD, 5);
  expect_reg(REG_RING_RD, 0, '1, "RING_RD write before the first frame");
  expect_reg(REG_ERR_INFO, 1 << ERR_RD_INDEX, '1, "ERR_INFO.RD_INDEX");
  expect_reg(REG_INT_STATUS, IRQ_ERROR, '1, "INT_STATUS.ERROR");
  check(irq === 1'b0, "o_irq high with every source disabled");
  apb_write(REG_INT_ENABLE, IRQ_ERROR);
  repeat (2) @(posedge clk);
  check(irq === 1'b1, "o_irq low with ERROR set and enabled");
  apb_write(REG_INT_STATUS, 0);
  apb_write(REG_INT_STATUS, IRQ_DONE);
  apb_write(REG_INT_STATUS, '1, 4'b0000);
  expect_reg(REG_INT_STATUS, IRQ_ERROR, '1, "INT_STATUS after writes of 0, DONE and no strobe");
  apb_write(REG_INT_STATUS, IRQ_ERROR);
  expect_reg(REG_INT_STATUS, 0, '1, "INT_STATUS after W1C");
  repeat (2) @(posedge clk);
  check(irq === 1'b0, "o_irq high after the W1C");
  apb_write(REG_ERR_INFO, 1 << ERR_CFG);
  expect_reg(REG_ERR_INFO, 1 << ERR_RD_INDEX, '1, "ERR_INFO after a W1C of another bit");
  apb_write(REG_ERR_INFO, 1 << ERR_RD_INDEX);
  expect_reg(REG_ERR_INFO, 0, '1, "ERR_INFO after W1C");
  apb_write(REG_ERR_INFO, 1 << ERR_STAGE_FULL);
  expect_reg(REG_ERR_INFO, 0, '1, "ERR_INFO.STAGE_FULL after a write of one");
  apb_write(REG_INT_ENABLE, 0);

  // configuration checks
  test_config_codes();

  // first frame
  expect_model_records_for_legal();
endtask

// One start per check code, each refused with no AXI traffic.
task automatic refuse_start(input int code, input string what);
  logic [31:0] data;
  int model_code = skr_model_run(int'(DESC_EN), int'(BUDGET_EN));
  check_equal(model_code, code, {"model code for ", what});
  axi_quiet = 1;
  apb_write(REG_CTRL, 1 << CTRL_START);
  repeat (20) @(posedge clk);
  reg_read(REG_STATUS, data);
  check_equal(data[23:16], code, {"STATUS.CFG_CODE for ", what});
  check_equal(data[2:0], 0, {"STATUS busy, held or waiting after a refused start: ", what});
  expect_reg(REG_ERR_INFO, 1 << ERR_CFG, '1, {"ERR_INFO after ", what});
  expect_reg(REG_INT_STATUS, IRQ_ERROR, '1, {"INT_STATUS after ", what});
  expect_reg(REG_CNT_CYCLES, 0, '1, {"CNT_CYCLES after ", what});
  expect_reg(REG_RING_WR, 0, '1, {"RING_WR after ", what});
  clear_interrupts();
endtask

int legal_count = 0;

task automatic legal_frame();
  program_frame("adjacent_128x64", "one_octave", 0, 64, 64, 1, 64, legal_count);
endtask

task automatic test_config_codes();
  logic [31:0] coef, pitch;
  legal_frame();
  pitch = staged_regs[int'(REG_IN_PITCH)];
  write_staged(REG_FRAME_SIZE, 72 | 64 << 16);
  refuse_start(1, "width 72");
  write_staged(REG_FRAME_SIZE, 48 | 64 << 16);
  refuse_start(1, "width 48");
  write_staged(REG_FRAME_SIZE, 3856 | 64 << 16);
  refuse_start(1, "width 3856");
  write_staged(REG_RING_SIZE, 1);
  write_staged(REG_FRAME_SIZE, 72 | 60 << 16);
  refuse_start(1, "width 72, height 60 and ring size 1");
  write_staged(REG_RING_SIZE, 64);
  write_staged(REG_FRAME_SIZE, 64 | 60 << 16);
  refuse_start(2, "height 60");
  write_staged(REG_FRAME_SIZE, 64 | 56 << 16);
  refuse_start(2, "height 56");
  write_staged(REG_FRAME_SIZE, 64 | 2168 << 16);
  refuse_start(2, "height 2168");
  write_staged(REG_FRAME_SIZE, 64 | 64 << 16);
  write_staged(REG_FORMAT, 2);
  refuse_start(3, "FORMAT 2");
  write_staged(REG_FORMAT, 32'h8000_0000);
  refuse_start(3, "FORMAT bit 31");
  write_staged(REG_FORMAT, 0);
  write_staged(REG_OCTAVES, 0);
  refuse_start(4, "octaves 0");
  write_staged(REG_OCTAVES, 5);
  refuse_start(4, "octaves 5");
  write_staged(REG_OCTAVES, 1);
  write_staged(REG_STRIPE_W, 96);
  refuse_start(5, "stripe 96");
  write_staged(REG_STRIPE_W, 576);
  refuse_start(5, "stripe 576");
  write_staged(REG_STRIPE_W, 0);
  refuse_start(5, "stripe 0");
  write_staged(REG_STRIPE_W, 64);
  write_staged(REG_IN_ADDR_LO, IN_ADDR[31:0] + 8);
  refuse_start(6, "input address + 8");
  write_staged(REG_IN_ADDR_LO, IN_ADDR[31:0]);
  write_staged(REG_IN_PITCH, 48);
  refuse_start(6, "input pitch 48 for a width of 64");
  write_staged(REG_IN_PITCH, 72);
  refuse_start(6, "input pitch 72");
  write_staged(REG_FORMAT, 1);
  write_staged(REG_IN_PITCH, 112);
  refuse_start(6, "10-bit pitch 112 for a width of 64");
  write_staged(REG_FORMAT, 0);
  write_staged(REG_IN_PITCH, pitch);
  write_staged(REG_OCTAVES, 2);
  write_staged(REG_BASE1_ADDR_LO, base_addr[1][31:0] + 4);
  refuse_start(7, "octave 1 base + 4");
  write_staged(REG_BASE1_ADDR_LO, base_addr[1][31:0]);
  write_staged(REG_BASE1_PITCH, 48);
  refuse_start(7, "octave 1 pitch 48 for a width of 32");
  write_staged(REG_BASE1_PITCH, base_pitch[1]);
  write_staged(12'(REG_BASE1_PITCH + 32), 8);
  write_staged(REG_OCTAVES, 4);
  refuse_start(7, "octave 3 pitch 8 with four octaves");
  write_staged(12'(REG_BASE1_PITCH + 32), base_pitch[3]);
  write_staged(REG_OCTAVES, 1);
  write_staged(REG_RING_BASE_LO, RING_ADDR[31:0] + 8);
  refuse_start(8, "ring base + 8");
  write_staged(REG_RING_BASE_LO, RING_ADDR[31:0]);
  write_staged(REG_RING_SIZE, 1);
  refuse_start(9, "ring size 1");
  write_staged(REG_RING_SIZE, 0);
  refuse_start(9, "ring size 0");
  write_staged(REG_RING_SIZE, 64);
  coef = staged_regs[int'(REG_COEF)];
  write_staged(REG_COEF, coef + 1);
  refuse_start(11, "bank 0 scale 0 sum + 1");
  write_staged(REG_COEF, coef);
  coef = staged_regs['h400+'h40*5+4];
  write_staged(12'('h400 + 'h40 * 5 + 4), coef - 1);
  refuse_start(11, "bank 0 scale 5 sum - 2");
  write_staged(12'('h400 + 'h40 * 5 + 4), coef);
  coef = staged_regs['h600+'h40*2];
  write_staged(12'('h600 + 'h40 * 2), coef + 2);
  write_staged(REG_OCTAVES, 2);
  refuse_start(12, "bank 1 scale 2 sum + 2 with two octaves");
  write_staged(12'('h600 + 'h40 * 2), coef);
  refuse_stage_codes();
  write_staged(12'('h600 + 'h40 * 2), coef + 2);
  write_staged(REG_OCTAVES, 1);
  // bank 1 stays wrong: a single octave does not check it
endtask

// One start for each staging check, the legal frame around it.
task automatic refuse_stage_codes();
  longint ring_end = RING_ADDR + 64 * RECORD_BYTES;
  longint in_end = IN_ADDR + 63 * longint'(staged_regs[int'(REG_IN_PITCH)]) + 64;
  longint base_end = base_addr[1] + 31 * longint'(base_pitch[1]) + 64;
  write_staged(REG_OCTAVES, 2);
  write_staged(REG_STAGE_BASE_LO, STAGE_ADDR[31:0] + 8);
  refuse_start(13, "staging base + 8");
  write_staged(REG_STAGE_BASE_LO, STAGE_ADDR[31:0]);
  write_staged(REG_STAGE_SIZE, 0);
  refuse_start(13, "staging size 0");
  set_stage(RING_ADDR + 8, 16);
  refuse_start(13, "staging base unaligned inside the ring");
  set_stage(ring_end - 16, 16);
  refuse_start(14, "staging starting in the last beat of the ring");
  set_stage(RING_ADDR - 16 * RECORD_BYTES + 16, 16);
  refuse_start(14, "staging ending in the first beat of the ring");
  set_stage(base_end - 16, 16);
  refuse_start(15, "staging starting in the last beat of the octave 1 base");
  set_stage(IN_ADDR, 1);
  refuse_start(16, "staging at the input address");
  set_stage(in_end - 16, 1);
  refuse_start(16, "staging starting in the last beat of the input");
  set_stage(STAGE_ADDR, STAGE_CAPACITY);
endtask

task automatic expect_model_records_for_legal();
  logic [31:0] data;
  int code = skr_model_run(int'(DESC_EN), int'(BUDGET_EN));
  check_equal(code, 0, "model code of the legal frame");
  legal_count = skr_model_record_count();
  expect_model_records();
  apb_write(REG_INT_ENABLE, IRQ_DONE);
  start_frame();
  host_on = 1;
  wait_done("first frame");
  check_clean_end(legal_count);
  begin
    counter_set_t copies, model_copies, counters;
    read_copies(copies);
    take_model_copies(model_copies);
    read_counter_set(int'(REG_CNT_CANDIDATES), counters);
    compare_counter_sets(copies, model_copies, 0, "copy of the first frame against the model");
    compare_counter_sets(copies, counters, 1, "copy of the first frame against its counter");
  end

  // read index range of the working ring
  apb_write(REG_RING_RD, 64);
  expect_reg(REG_ERR_INFO, 1 << ERR_RD_INDEX, '1, "ERR_INFO after RING_RD 64 in a ring of 64");
  expect_reg(REG_RING_RD, host_read, '1, "RING_RD after a refused write");
  apb_write(REG_ERR_INFO, '1);
  apb_write(REG_INT_STATUS, '1);
  reg_read(REG_RING_WR, data);
  check_equal(data, legal_count % 64, "RING_WR after the first frame");
endtask

// Two frames back to back through a held start, then a drain wait.
task automatic test_staged();
  logic [31:0] data;
  int count_a, count_b;
  set_traffic("random");
  program_frame("noise_128x128", "one_octave", 0, 128, 0, 1, 1024, count_a);
  expect_model_records();
  apb_write(REG_INT_ENABLE, IRQ_DONE);
  start_frame();
  host_on = 1;
  wait_reads(20);
  expect_reg(REG_STATUS, 1 << STATUS_BUSY, 32'h7, "STATUS during frame A");

  // staged write, held start and overrun
  write_staged(REG_FRAME_SIZE, 64 | frame_h << 16);
  expect_reg(REG_FRAME_SIZE, 64 | frame_h << 16, '1, "staged FRAME_SIZE read back");
  start_held = 1;
  apb_write(REG_CTRL, 1 << CTRL_START);
  expect_reg(REG_STATUS, 1 << STATUS_BUSY | 1 << STATUS_HELD, 32'h7, "STATUS with a held start");
  apb_write(REG_CTRL, 1 << CTRL_START);
  expect_reg(REG_ERR_INFO, 1 << ERR_START_OVERRUN, '1, "ERR_INFO after a second start");
  check(irq === 1'b0, "o_irq high before ERROR is enabled");
  apb_write(REG_INT_ENABLE, IRQ_DONE | IRQ_ERROR);
  repeat (2) @(posedge clk);
  check(irq === 1'b1, "o_irq low with ERROR enabled during a frame");
  apb_write(REG_ERR_INFO, 1 << ERR_START_OVERRUN);
  apb_write(REG_INT_STATUS, IRQ_ERROR);
  apb_write(REG_INT_ENABLE, IRQ_DONE);
  repeat (2) @(posedge clk);
  check(irq === 1'b0, "o_irq high after the overrun was cleared");

  count_b = skr_model_run(int'(DESC_EN), int'(BUDGET_EN));
  check_equal(count_b, 0, "model code of frame B");
  count_b = skr_model_record_count();
  expect_model_records();
  $display("%0s: frame A %0d records, frame B %0d records", test_name, count_a, count_b);
  check(count_b != count_a || !same_records(0, count_a),
        "frame B on half the width gives records of its own");

  wait_done("frame A");
  start_cycle = u_mem.cycle;
  u_mem.restart_counts();
  start_held = 0;
  apb_write(REG_INT_STATUS, IRQ_DONE);
  expect_reg(REG_STATUS, 1 << STATUS_BUSY, 32'h7, "STATUS once the held start began");
  wait_done("frame B");
  check_clean_end(count_a + count_b);

  // A new ring waits for the host to take every record.
  clear_expected();
  host_stop();
  expect_model_records();
  start_frame();
  wait_done("frame C");
  check(count_b > 0, "frame C leaves records for the drain wait");
  apb_write(REG_INT_STATUS, IRQ_DONE);
  set_ring(RING_ADDR + 40'h10_0000, 512);
  axi_quiet = 1;
  apb_write(REG_CTRL, 1 << CTRL_START);
  repeat (10) @(posedge clk);
  expect_reg(REG_STATUS, 1 << STATUS_DRAIN_WAIT, 32'h7, "STATUS waiting for the drain");
  apb_write(REG_CTRL, 1 << CTRL_ABORT);
  expect_reg(REG_STATUS, 0, 32'h7, "STATUS after an abort of the waiting start");
  host_drain();
  check_equal(records_taken, count_b, "frame C records taken");
  repeat (50) @(posedge clk);
  expect_reg(REG_STATUS, 0, 32'h7, "STATUS after the drain with the start cancelled");
  expect_reg(REG_INT_STATUS, 0, '1, "INT_STATUS after an abort while idle");
  expect_reg(REG_ERR_INFO, 0, ~(32'd1 << ERR_HELD_CANCELLED), "ERR_INFO after an abort while idle");
  apb_write(REG_ERR_INFO, '1);

  clear_expected();
  expect_model_records();
  start_frame();
  host_on = 1;
  wait_done("frame D in the new ring");
  check_clean_end(count_b);
  check_equal(host_read, count_b % 512, "read index in the new ring");
endtask

// Reset during traffic, an access in the first clock after it, then a clean frame.
task automatic test_reset();
  logic [31:0] data;
  bit error, ready_first;
  int count, target;
  set_traffic("random");
  program_frame("blobs_256x128", "one_octave", 0, 128, 0, 1, 0, count);
  expect_model_records();
  apb_write(REG_INT_ENABLE, IRQ_DONE);
  start_frame();
  host_on = 1;
  target  = 40 + pick(host_rand, 0, 100);
  wait_reads(target);
  host_stop();
  clear_expected();

  // setup phase in the last clock of reset, access phase in the first clock after it
  axi_quiet = 1;
  apb_request(APB_RESET_ACCESS, 0, REG_STATUS, 0, 0, 4, data, error, ready_first);
  check(ready_first, "PREADY low in the first clock after reset");
  check(!error, "PSLVERR on the first access after reset");
  check_equal(data, 0, "STATUS in the first clock after reset");
  host_read = 0;
  ring_base = 0;
  ring_size = 0;
  staged_regs.delete();
  skr_model_reset();

  expect_reg(REG_RING_WR, 0, '1, "RING_WR after reset");
  expect_reg(REG_RING_RD, 0, '1, "RING_RD after reset");
  expect_reg(REG_INT_STATUS, 0, '1, "INT_STATUS after reset");
  expect_reg(REG_INT_ENABLE, 0, '1, "INT_ENABLE after reset");
  expect_reg(REG_ERR_INFO, 0, '1, "ERR_INFO after reset");
  expect_reg(REG_RING_WATERMARK, 32'hFFFF, '1, "RING_WATERMARK after reset");
  expect_reg(REG_FRAME_SIZE, 0, '1, "FRAME_SIZE after reset");
  expect_reg(REG_COEF, 0, '1, "COEF after reset");
  for (int offset = 'h100; offset <= 'h150; offset += 4)
    expect_reg(12'(offset), 0, '1, "counter after reset");
  repeat (100) @(posedge clk);

  program_frame("blobs_256x128", "one_octave", 0, 128, 0, 1, 0, count);
  expect_model_records();
  apb_write(REG_INT_ENABLE, IRQ_DONE);
  start_frame();
  host_on = 1;
  wait_done("frame after reset");
  check_clean_end(count);
endtask

// Stop paths: abort, error responses and a wrong read ID, then a clean frame.
task automatic test_stop();
  string kind = "abort";
  logic [31:0] data, records, dropped;
  int count, target, error_bits, visible;
  string scene = "blobs_256x128", settings = "one_octave", traffic = "random";
  bit held = $test$plusargs("HELD");
  void'($value$plusargs("STOP=%s", kind));
  void'($value$plusargs("STOP_SCENE=%s", scene));
  void'($value$plusargs("STOP_SETTINGS=%s", settings));
  void'($value$plusargs("STOP_TRAFFIC=%s", traffic));
  set_traffic(traffic);
  program_frame(scene, settings, 0, 64, 0, 1, 0, count);
  expect_model_records();
  check(count >= 4, "the scene gives enough records for a stop");
  target = 1 + int'(pick(host_rand, 0, 1));

  case (kind)
    "read", "decerr_read", "bad_id": begin
      u_mem.read_error_burst = 30 + pick(host_rand, 0, 100);
      u_mem.read_error_resp = kind == "decerr_read" ? AXI_RESP_DECERR : AXI_RESP_SLVERR;
      u_mem.read_error_bad_id = kind == "bad_id";
      error_bits = 1 << ERR_AXI_READ;
    end
    "write", "decerr_write", "write_split": begin
      // record 1 crosses a 4 KB boundary, so its second burst starts there
      longint record = RING_ADDR + longint'(target) * RECORD_BYTES;
      longint boundary = (record + RECORD_BYTES) & ~longint'(AXI_BOUNDARY - 1);
      if (kind == "write_split") begin
        target   = 1;
        record   = RING_ADDR + RECORD_BYTES;
        boundary = (record + RECORD_BYTES) & ~longint'(AXI_BOUNDARY - 1);
        check(boundary > record, "record 1 of the ring crosses 4 KB");
        u_mem.write_error_low = boundary;
      end else begin
        u_mem.write_error_low = record;
      end
      u_mem.write_error_high = record + RECORD_BYTES;
      u_mem.write_error_resp = kind == "decerr_write" ? AXI_RESP_DECERR : AXI_RESP_SLVERR;
      error_bits = 1 << ERR_AXI_WRITE;
    end
    default: error_bits = 1 << ERR_ABORTED;
  endcase
  if (held) error_bits |= 1 << ERR_HELD_CANCELLED;

  if (u_mem.read_error_burst != 0)
    $display("%0s: %0s response on read burst %0d", test_name, kind, u_mem.read_error_burst);
  if (u_mem.write_error_high != 0)
    $display(
        "%0s: %0s response on write bursts touching 0x%010h to 0x%010h",
        test_name,
        kind,
        u_mem.write_error_low,
        u_mem.write_error_high
    );

  apb_write(REG_INT_ENABLE, IRQ_DONE);
  start_frame();
  host_on = 1;
  if (held) begin
    wait_reads(10);
    apb_write(REG_CTRL, 1 << CTRL_START);
  end
  if (kind == "abort") begin
    int abort_after = 40 + pick(host_rand, 0, 300);
    wait_reads(abort_after);
    apb_write(REG_CTRL, 1 << CTRL_ABORT | (held ? 1 << CTRL_START : 0));
    $display("%0s: abort written after read burst %0d, write burst %0d", test_name,
             u_mem.read_bursts, u_mem.write_bursts);
  end else begin
    longint limit = cycle + 10 * front_pairs() + 50_000;
    while (u_mem.read_errors_sent + u_mem.write_errors_sent == 0 && irq !== 1'b1 && cycle < limit)
    @(posedge clk);
  end

  // Only the transfers in flight stand between the stop and DONE.
  wait_done({kind, " stop"}, 20_000);
  repeat (200) @(posedge clk);
  host_drain();

  expect_reg(REG_ERR_INFO, error_bits, '1, {"ERR_INFO after the ", kind, " stop"});
  expect_reg(REG_INT_STATUS, IRQ_DONE | (kind == "abort" ? 0 : IRQ_ERROR), '1, {
             "INT_STATUS after the ", kind, " stop"});
  expect_reg(REG_STATUS, 0, 32'h0000_0007, "STATUS after the stop");
  reg_read(REG_CNT_RECORDS, records);
  reg_read(REG_CNT_DROP_ERROR, dropped);
  reg_read(REG_RING_WR, data);
  visible = int'(data);
  check_equal(records, records_taken, "CNT_RECORDS against the records taken");
  check_equal(visible, records_taken % ring_size, "RING_WR against the records taken");
  check(records_taken <= count, "no more records than the model");
  if (kind == "write" || kind == "decerr_write" || kind == "write_split") begin
    check_equal(records_taken, target, "records visible before the failed record");
    check(dropped >= 1, "CNT_DROP_ERROR counts the failed record");
    check(u_mem.write_errors_sent >= 1, "the write error was injected");
  end else if (kind != "abort") begin
    check(u_mem.read_errors_sent >= 1, "the read error was injected");
  end
  $display("%0s: %0s stop kept %0d of %0d records, %0d dropped for the stop", test_name, kind,
           records_taken, count, dropped);
  check_counters(1);

  // a clean frame with the same ring continues at the visible index
  u_mem.read_error_burst  = 0;
  u_mem.read_error_bad_id = 0;
  u_mem.write_error_low   = 0;
  u_mem.write_error_high  = 0;
  clear_interrupts();
  clear_expected();
  expect_model_records();
  start_frame();
  host_on = 1;
  wait_done("frame after the stop");
  check_clean_end(count);
endtask

`include "skr_tb_ring_tests.svh"
`include "skr_tb_kp_tests.svh"
`include "skr_tb_measure_tests.svh"
`include "skr_tb_merge_tests.svh"
`include "skr_tb_copy_tests.svh"
`include "skr_tb_reset_tests.svh"

// MAIN
initial begin
  int seed;
  string traffic;
  seed = 1;
  traffic = "random";
  void'($value$plusargs("TEST=%s", test_name));
  full_records = $test$plusargs("FULL_RECORDS");
  skr_tb_log::test_name = test_name;
  void'($value$plusargs("SEED=%d", seed));
  void'($value$plusargs("CASES=%s", cases_dir));
  void'($value$plusargs("TRAFFIC=%s", traffic));
  void'($value$plusargs("WATCHDOG=%d", watchdog_limit));
  void'($value$plusargs("HOST_DELAY=%d", host_delay_max));
  void'($value$plusargs("HOST_BATCH=%d", host_batch_max));
  set_traffic(traffic);
  u_mem.rand_state = seed_state(seed, 1);
  host_rand = seed_state(seed, 2);
  apb_rand = seed_state(seed, 3);
  $display("%0s: seed %0d, traffic %0s, DESC_EN %0d, BUDGET_EN %0d", test_name, seed, traffic,
           DESC_EN, BUDGET_EN);

  skr_mem_clear();
  skr_model_reset();
  reset_engine(5);

  case (test_name)
    "frame": test_frame();
    "regs": test_regs();
    "staged": test_staged();
    "reset": test_reset();
    "reset_keypoint": test_reset_keypoint();
    "stop": test_stop();
    "perf": test_perf();
    "ring_shrink": test_ring_shrink();
    "abort_mid_record": test_abort_mid_record();
    "meet_done": test_meet_done();
    "meet_ring_rd": test_meet_ring_rd();
    "ring_rd_visible": test_ring_rd_visible();
    "meet_begin": test_meet_begin();
    "peaks_ring_full": test_peaks_ring_full();
    "budget_off": test_budget_off();
    "perf_kp": test_perf_kp();
    "dump": test_dump();
    "widths": test_widths();
    "stage_full": test_stage_full();
    "ring_full_merge": test_ring_full_merge();
    "merge_stop": test_merge_stop();
    "stage_overlap": test_stage_overlap();
    "perf_merge": test_perf_merge();
    "copies": test_copies();
    default: check(0, {"unknown test ", test_name});
  endcase
  repeat (20) @(posedge clk);
  finish_run();
end
