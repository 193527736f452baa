// COVER POINTS OF THE MERGE
// Each is set by a test once it has seen the event at the ports or in a
// register read. The cover properties are bound to the testbench.
bit cover_stage_overflow = 0;
bit cover_ring_full_in_merge = 0;
bit cover_stop_in_staging = 0;
bit cover_stop_in_merge = 0;

// COMMON STEPS
// Records of the passes before a given one, in the model's last run.
function automatic int records_before(int pass);
  int total = 0;
  for (int octave = 0; octave < pass; octave++) total += skr_model_pass_records(octave);
  return total;
endfunction

function automatic int pass_counter(int pass, logic [11:0] offset);
  return pass < 0 ? 0 : skr_model_pass_counter(pass, int'(offset));
endfunction

// Runs a frame that the model predicts in full and checks its end.
task automatic run_clean_frame(input string what, input int count);
  clear_expected();
  expect_model_records();
  start_frame();
  host_on = 1;
  wait_done(what);
  check_clean_end(count);
endtask

task automatic set_stage_checked(input longint base, input int records, input int code,
                                 input string what);
  set_stage(base, records);
  check_equal(skr_model_run(int'(DESC_EN), int'(BUDGET_EN)), code, {"model code for ", what});
endtask

// Polls STATUS until the pass is in the phase asked for, or the frame ends.
task automatic wait_phase(input int pass, input bit merge, output logic [31:0] status);
  longint limit = cycle + 10 * front_pairs() + 50_000;
  forever begin
    reg_read(REG_STATUS, status);
    if (!status[STATUS_BUSY] || cycle >= limit) break;
    if (int'(status[STATUS_OCTAVE_LSB+:2]) == pass && status[STATUS_MERGE] == merge) break;
  end
endtask

// STRIPE WIDTH INVARIANCE
// One scene at every legal stripe width, each frame in a fresh ring of its
// own. Every ring must hold the bytes of the first, record for record and
// in the slot left free.
task automatic test_widths();
  int widths[] = '{64, 128, 192, 256, 320, 384, 448, 512};
  int unsigned first_words[$];
  longint first_ring = RING_ADDR;
  int count, first_count = -1, ring_records;
  string scene = "border_640x64";
  void'($value$plusargs("SCENE=%s", scene));
  apb_write(REG_INT_ENABLE, IRQ_DONE);

  foreach (widths[index]) begin
    longint base = RING_ADDR + longint'(index) * 40'h10_0000;
    int mismatches = 0;
    program_frame(scene, "one_octave", 0, widths[index], 0, 1, 0, count);
    if (first_count < 0) begin
      first_count  = count;
      ring_records = count + 1;
      for (int record = 0; record < count; record++)
      for (int word = 0; word < RECORD_WORDS; word++)
      first_words.push_back(skr_model_record_word(record, word));
    end
    check_equal(count, first_count, $sformatf("model records at width %0d", widths[index]));
    for (int record = 0; record < count && record < first_count; record++)
    for (int word = 0; word < RECORD_WORDS; word++)
    if (32'(skr_model_record_word(record, word)) != first_words[record*RECORD_WORDS+word])
      mismatches++;
    check(mismatches == 0, $sformatf(
          "model records at width %0d differ from width %0d", widths[index], widths[0]));
    set_ring(base, ring_records);
    paint_ring(base, ring_records);
    run_clean_frame($sformatf("frame at width %0d", widths[index]), count);

    // ring bytes against the ring of the first width
    mismatches = 0;
    for (longint offset = 0; offset < longint'(ring_records) * RECORD_BYTES; offset += 16) begin
      int unsigned seen[4], first[4];
      bit same = 1;
      skr_mem_read_beat(base + offset, seen);
      skr_mem_read_beat(first_ring + offset, first);
      for (int word = 0; word < 4; word++) if (seen[word] != first[word]) same = 0;
      if (!same) begin
        mismatches++;
        if (mismatches == 1)
          check(0, $sformatf(
                "width %0d: ring byte %0d (record %0d) differs from width %0d",
                widths[index],
                offset,
                offset / RECORD_BYTES,
                widths[0]
                ));
      end
    end
    check(mismatches == 0, $sformatf(
          "width %0d: %0d ring beats differ from width %0d", widths[index], mismatches, widths[0]));
    $display("%0s: width %0d, %0d records, ring at 0x%010h, %0d beats differ from width %0d",
             test_name, widths[index], count, base, mismatches, widths[0]);
  end
endtask

// STAGING OVERFLOW
// Pass 0 has one record more than the staging capacity and is dropped
// whole. Pass 1 stages from record 0 again and is merged. A second frame
// with the capacity equal to pass 0 loses nothing.
task automatic test_stage_full();
  string scene = "cloud_1024x256", settings = "low_contrast";
  int stripe = 128, count, all_count, first_pass, second_pass;
  logic [31:0] data;
  void'($value$plusargs("SCENE=%s", scene));
  void'($value$plusargs("SETTINGS=%s", settings));
  void'($value$plusargs("STRIPE=%d", stripe));

  program_frame(scene, settings, 0, stripe, 0, 2, 0, all_count);
  first_pass  = skr_model_pass_records(0);
  second_pass = skr_model_pass_records(1);
  check(first_pass > second_pass + 1 && second_pass > 0, $sformatf(
        "passes of %0d and %0d records suit the test", first_pass, second_pass));
  set_stage_checked(STAGE_ADDR, first_pass - 1, 0, "a capacity one short of pass 0");
  count = skr_model_record_count();
  check_equal(count, second_pass, "model records with pass 0 over the capacity");
  check_equal(skr_model_stage_full(), 1, "model STAGE_FULL");
  check_equal(skr_model_counter(int'(REG_CNT_DROP_STAGE)), first_pass, "model CNT_DROP_STAGE");
  $display("%0s: passes of %0d and %0d records, STAGE_SIZE %0d", test_name, first_pass,
           second_pass, first_pass - 1);

  apb_write(REG_INT_ENABLE, IRQ_DONE);
  run_clean_frame("frame with pass 0 over the capacity", count);
  cover_stage_overflow = 1;
  check(u_check.stage_bursts > 0, "staging writes before the overflow");
  clear_interrupts();
  expect_reg(REG_ERR_INFO, 0, '1, "ERR_INFO after a W1C of STAGE_FULL");
  expect_reg(REG_INT_STATUS, 0, '1, "INT_STATUS after a W1C of ERROR");

  set_stage_checked(STAGE_ADDR, first_pass, 0, "a capacity equal to pass 0");
  check_equal(skr_model_stage_full(), 0, "model STAGE_FULL at the capacity");
  run_clean_frame("frame with pass 0 at the capacity", all_count);
  reg_read(REG_CNT_DROP_STAGE, data);
  check_equal(data, 0, "CNT_DROP_STAGE at the capacity");
endtask

// RING FULL DURING A MERGE
// A ring far smaller than a pass and a host slower than the merge. The host
// polls STATUS and the ring-full count while it drains.
task automatic test_ring_full_merge();
  string scene = "cloud_1024x256", settings = "low_contrast";
  int stripe = 256, ring = 64, octaves = 2, count;
  logic [31:0] status, dropped, records, first_seen;
  void'($value$plusargs("SCENE=%s", scene));
  void'($value$plusargs("STRIPE=%d", stripe));
  void'($value$plusargs("RING=%d", ring));
  void'($value$plusargs("OCTAVES=%d", octaves));
  skips_allowed = 1;
  program_frame(scene, settings, 0, stripe, 0, octaves, ring, count);
  check(count > 4 * ring, $sformatf("%0d records against a ring of %0d", count, ring));
  expect_model_records();
  apb_write(REG_INT_ENABLE, IRQ_DONE);
  start_frame();
  host_on = 1;

  // A drop counted while MERGE is set, seen on both sides of it. The wait
  // outside the merge ends at DONE, so the frame's clock count is checked
  // against the clock DONE rose in.
  first_seen = '1;
  while (irq !== 1'b1) begin
    reg_read(REG_STATUS, status);
    if (!status[STATUS_MERGE]) begin
      for (int wait_clock = 0; wait_clock < 20 && irq !== 1'b1; wait_clock++) @(posedge clk);
      continue;
    end
    reg_read(REG_CNT_DROP_RING_FULL, dropped);
    if (first_seen == '1) first_seen = dropped;
    reg_read(REG_STATUS, status);
    if (status[STATUS_MERGE] && dropped > first_seen) cover_ring_full_in_merge = 1;
  end
  wait_done("frame with a small ring");

  host_drain();
  reg_read(REG_CNT_RECORDS, records);
  reg_read(REG_CNT_DROP_RING_FULL, dropped);
  check_equal(records, records_taken, "CNT_RECORDS against the records taken");
  check_equal(records + dropped, count, "records and ring-full drops against the model");
  check(dropped > 0, "the ring filled");
  check(records_skipped <= int'(dropped), "records missing beyond the ring-full drops");
  check(cover_ring_full_in_merge, "a ring-full drop counted while STATUS.MERGE was set");
  expect_reg(REG_ERR_INFO, 0, '1, "ERR_INFO after ring-full drops");
  check_counters(1);
  $display("%0s: %0d records taken, %0d dropped for a full ring of %0d", test_name, records_taken,
           dropped, ring);
endtask

// STOPS IN BOTH PHASES
// +STOP=abort, stage_write, stage_read or ring_write, +RESP=slverr or
// decerr, +PHASE=staging or merge (for an abort), +PASS=0 or 1.
// +NO_HOST with a small +RING leaves ring-full drops before an abort.
task automatic test_merge_stop();
  string kind = "abort", response = "slverr", phase = "merge";
  string scene = "cloud_1024x256", settings = "low_contrast";
  int pass = 0, stripe = 256, ring = 0, count, earlier, pass_records, position, stage_index;
  int error_bits, low_visible, high_visible, lost_bound, first_index;
  bit no_host = $test$plusargs("NO_HOST");
  bit merge_stop;
  longint record_addr, limit;
  logic [31:0] status, value[int];
  logic [1:0] resp;
  void'($value$plusargs("STOP=%s", kind));
  void'($value$plusargs("RESP=%s", response));
  void'($value$plusargs("PHASE=%s", phase));
  void'($value$plusargs("PASS=%d", pass));
  void'($value$plusargs("RING=%d", ring));
  void'($value$plusargs("SCENE=%s", scene));
  resp = response == "decerr" ? AXI_RESP_DECERR : AXI_RESP_SLVERR;
  merge_stop = kind == "stage_read" || kind == "ring_write" || (kind == "abort" && phase == "merge");

  set_traffic("random");
  program_frame(scene, settings, 0, stripe, 0, 2, ring, count);
  expect_model_records();
  earlier = records_before(pass);
  pass_records = skr_model_pass_records(pass);
  check(pass_records >= 4, $sformatf("pass %0d gives %0d records", pass, pass_records));
  position = int'(pick(host_rand, 0, pass_records - 1));
  stage_index = skr_model_record_stage_index(earlier + position);
  $display("%0s: %0s stop in the %0s phase of pass %0d, passes of %0d and %0d records", test_name,
           kind, merge_stop ? "merge" : "staging", pass, skr_model_pass_records(0),
           skr_model_pass_records(1));

  // Records visible at the end, as far as the stop decides them.
  low_visible  = earlier;
  high_visible = earlier + pass_records;
  case (kind)
    "stage_write": begin
      high_visible = earlier;
      error_bits   = 1 << ERR_AXI_WRITE;
    end
    "stage_read": begin
      high_visible = earlier + position;
      error_bits   = 1 << ERR_AXI_READ;
    end
    "ring_write": begin
      low_visible  = earlier + position;
      high_visible = earlier + position;
      error_bits   = 1 << ERR_AXI_WRITE;
    end
    default: begin
      if (!merge_stop) high_visible = earlier;
      error_bits = 1 << ERR_ABORTED;
    end
  endcase
  if (no_host) begin
    low_visible  = 0;
    high_visible = ring - 1;
  end

  apb_write(REG_INT_ENABLE, IRQ_DONE);
  start_frame();
  first_index = host_read;
  host_on = !no_host;

  // The error goes on a record of the pass asked for, so pass 1 waits for
  // its first stripe read before the range is set.
  if (pass > 0 && kind != "abort") begin
    limit = cycle + 10 * front_pairs() + 50_000;
    while (u_check.pass < pass && irq !== 1'b1 && cycle < limit) @(posedge clk);
    check(u_check.pass == pass, $sformatf("pass %0d began", pass));
  end
  case (kind)
    "stage_write": begin
      record_addr = staged_addr(int'(REG_STAGE_BASE_LO)) + longint'(stage_index) * RECORD_BYTES;
      u_mem.write_error_low = record_addr;
      u_mem.write_error_high = record_addr + RECORD_BYTES;
      u_mem.write_error_resp = resp;
    end
    "stage_read": begin
      record_addr = staged_addr(int'(REG_STAGE_BASE_LO)) + longint'(stage_index) * RECORD_BYTES;
      u_mem.read_error_low = record_addr;
      u_mem.read_error_high = record_addr + RECORD_BYTES;
      u_mem.read_error_resp = resp;
    end
    "ring_write": begin
      record_addr = ring_base + longint'((first_index + earlier + position) % ring_size) * RECORD_BYTES;
      u_mem.write_error_low = record_addr;
      u_mem.write_error_high = record_addr + RECORD_BYTES;
      u_mem.write_error_resp = resp;
    end
    default: ;
  endcase
  if (kind != "abort")
    $display(
        "%0s: %0s on bursts touching 0x%010h, merged record %0d of pass %0d, staged as %0d",
        test_name,
        response,
        record_addr,
        position,
        pass,
        stage_index
    );

  if (kind == "abort") begin
    if (merge_stop && no_host) begin
      logic [31:0] dropped;
      wait_phase(pass, 1, status);
      do reg_read(REG_CNT_DROP_RING_FULL, dropped); while (dropped == 0 && irq !== 1'b1);
    end else if (merge_stop) begin
      wait_phase(pass, 1, status);
      repeat (pick(host_rand, 0, 4 * pass_records)) @(posedge clk);
    end else begin
      int unsigned bursts;
      wait_phase(pass, 0, status);
      bursts = u_check.stage_bursts + pick(host_rand, 1, pass_records / 2);
      while (u_check.stage_bursts < bursts && irq !== 1'b1) @(posedge clk);
    end
    reg_read(REG_STATUS, status);
    apb_write(REG_CTRL, 1 << CTRL_ABORT);
    check(
        status[STATUS_BUSY] && int'(status[STATUS_OCTAVE_LSB+:2]) == pass &&
            status[STATUS_MERGE] == merge_stop,
        $sformatf(
        "STATUS 0x%08h before the abort, pass %0d in the %0s phase expected",
        status,
        pass,
        merge_stop ? "merge" : "staging"
        ));
    if (status[STATUS_BUSY]) begin
      if (status[STATUS_MERGE]) cover_stop_in_merge = 1;
      else cover_stop_in_staging = 1;
    end
  end else begin
    limit = cycle + 10 * front_pairs() + 50_000;
    while (u_mem.read_errors_sent + u_mem.write_errors_sent == 0 && irq !== 1'b1 && cycle < limit)
    @(posedge clk);
    check(u_mem.read_errors_sent + u_mem.write_errors_sent > 0, {kind, ": the error was sent"});
    check(u_check.pass == pass && u_check.merging == merge_stop, $sformatf(
          "%0s error sent in pass %0d, %0s phase",
          kind,
          u_check.pass,
          u_check.merging ? "merge" : "staging"
          ));
    if (u_check.merging) cover_stop_in_merge = 1;
    else cover_stop_in_staging = 1;
  end

  wait_done({kind, " stop"}, 50_000);
  repeat (200) @(posedge clk);
  if (!no_host) host_drain();
  else host_stop();

  // flags, visible records and counters
  expect_reg(REG_ERR_INFO, error_bits, '1, {"ERR_INFO after the ", kind, " stop"});
  expect_reg(REG_INT_STATUS, IRQ_DONE | (kind == "abort" ? 0 : IRQ_ERROR), '1, {
             "INT_STATUS after the ", kind, " stop"});
  expect_reg(REG_STATUS, 0, 32'h0000_000F, "STATUS after the stop");
  check_counters(1);
  value = last_counters;
  if (!no_host) begin
    check_equal(value[int'(REG_CNT_RECORDS)], records_taken,
                "CNT_RECORDS against the records taken");
    check(records_taken >= low_visible && records_taken <= high_visible, $sformatf(
          "%0d records visible, %0d to %0d expected", records_taken, low_visible, high_visible));
    check_equal(value[int'(REG_CNT_DROP_RING_FULL)], 0, "CNT_DROP_RING_FULL");
  end else begin
    check(value[int'(REG_CNT_RECORDS)] <= ring - 1, "CNT_RECORDS within the ring");
    check(value[int'(REG_CNT_DROP_RING_FULL)] > 0, "ring-full drops before the abort");
    expect_reg(REG_RING_WR, value[int'(REG_CNT_RECORDS)] % ring_size, '1, "RING_WR after the stop");
    host_drain();
    check_equal(records_taken, value[int'(REG_CNT_RECORDS)], "records taken after the stop");
  end
  check_equal(value[int'(REG_CNT_DROP_STAGE)], 0, "CNT_DROP_STAGE");
  lost_bound = kind == "abort" && merge_stop ? 0 : 1;
  check(value[int'(REG_CNT_DROP_ERROR)] >= lost_bound, "CNT_DROP_ERROR counts the lost records");

  // The passes before the stopped one ran whole. A merge stop comes after
  // the whole staging phase of its pass, with no keypoint left inside.
  foreach (value[offset]) begin
    if (skr_model_counter_known(
            offset
        ) == 0 || offset == int'(REG_CNT_RECORDS) || offset == int'(REG_CNT_DROP_ERROR) ||
            offset == int'(REG_CNT_DROP_RING_FULL) || offset == int'(REG_CNT_DROP_KP_STOP))
      continue;
    if (merge_stop)
      check_equal(value[offset], pass_counter(pass, 12'(offset)), $sformatf(
                  "counter 0x%03h after a merge stop", offset));
    else
      check(value[offset] >= pass_counter(pass - 1, 12'(offset)) && value[offset] <= pass_counter(
            pass, 12'(offset)), $sformatf(
            "counter 0x%03h = %0d outside [%0d, %0d]",
            offset,
            value[offset],
            pass_counter(
                pass - 1, 12'(offset)
            ),
            pass_counter(
                pass, 12'(offset)
            )
            ));
  end
  if (merge_stop) check_equal(value[int'(REG_CNT_DROP_KP_STOP)], 0, "CNT_DROP_KP_STOP");
  $display(
      "%0s: %0d records visible, CNT_RECORD_JOBS %0d, CNT_DROP_ERROR %0d, CNT_DROP_KP_STOP %0d",
      test_name, value[int'(REG_CNT_RECORDS)], value[int'(REG_CNT_RECORD_JOBS)],
      value[int'(REG_CNT_DROP_ERROR)], value[int'(REG_CNT_DROP_KP_STOP)]);

  // A clean frame follows, in the same ring unless that is too small.
  u_mem.read_error_low   = 0;
  u_mem.read_error_high  = 0;
  u_mem.write_error_low  = 0;
  u_mem.write_error_high = 0;
  clear_interrupts();
  if (ring_size <= count) begin
    set_ring(RING_ADDR + 40'h10_0000, count + 1);
    check_equal(skr_model_run(int'(DESC_EN), int'(BUDGET_EN)), 0, "model code in a larger ring");
  end
  run_clean_frame("frame after the stop", count);
endtask

// STAGING RANGE AGAINST THE OTHER BUFFERS
// Each overlap refuses the start. Ranges that only touch, a base buffer
// the frame does not use and a capacity clamped to 16,384 records let a
// frame run, and its writes must keep to their regions.
task automatic test_stage_overlap();
  longint ring_end, in_end, base_end, base2_end, touching;
  int count, pitch;
  string scene = "noise_128x128";
  void'($value$plusargs("SCENE=%s", scene));
  apb_write(REG_INT_ENABLE, IRQ_DONE);
  program_frame(scene, "one_octave", 0, 64, 0, 2, 0, count);
  pitch = int'(staged_regs[int'(REG_IN_PITCH)]);
  ring_end = ring_base_of_staged() + longint'(staged_regs[int'(REG_RING_SIZE)]) * RECORD_BYTES;
  in_end = IN_ADDR + longint'(frame_h - 1) * pitch + frame_w * (frame_fmt10 ? 2 : 1);
  base_end = base_addr[1] + longint'((frame_h >> 1) - 1) * base_pitch[1] + 2 * (frame_w >> 1);
  base2_end = base_addr[2] + longint'((frame_h >> 2) - 1) * base_pitch[2] + 2 * (frame_w >> 2);

  // refused
  set_stage(ring_end - 16, 16);
  refuse_start(14, "staging from the last beat of the ring");
  set_stage(RING_ADDR - 16 * RECORD_BYTES + 16, 16);
  refuse_start(14, "staging into the first beat of the ring");
  set_stage(RING_ADDR - 16, STAGE_CAPACITY);
  refuse_start(14, "staging over the whole ring");
  set_stage(RING_ADDR + RECORD_BYTES, 1);
  refuse_start(14, "staging inside the ring");
  set_stage(RING_ADDR - longint'(STAGE_CAPACITY) * RECORD_BYTES + 16, 65535);
  refuse_start(14, "a clamped capacity one beat into the ring");
  set_stage(base_end - 16, 16);
  refuse_start(15, "staging from the last beat of the octave 1 base");
  set_stage(base_addr[1] - 16 * RECORD_BYTES + 16, 16);
  refuse_start(15, "staging into the first beat of the octave 1 base");
  write_staged(REG_OCTAVES, 3);
  set_stage(base2_end - 16, 16);
  refuse_start(15, "staging in the octave 2 base with three octaves");
  write_staged(REG_OCTAVES, 2);
  set_stage(in_end - 16, 16);
  refuse_start(16, "staging from the last beat of the input");
  set_stage(IN_ADDR - 16 * RECORD_BYTES + 16, 16);
  refuse_start(16, "staging into the first beat of the input");
  if (!frame_fmt10) begin
    write_staged(REG_FORMAT, 1);
    write_staged(REG_IN_PITCH, 2 * frame_w + 16);
    set_stage(IN_ADDR + longint'(frame_h - 1) * (2 * frame_w + 16) + frame_w, 16);
    refuse_start(16, "staging after the last 8-bit row of a 10-bit input");
    write_staged(REG_FORMAT, 0);
    write_staged(REG_IN_PITCH, pitch);
  end
  set_stage(RING_ADDR + 8, 16);
  refuse_start(13, "an unaligned staging base inside the ring");

  // accepted
  touching = RING_ADDR - longint'(STAGE_CAPACITY) * RECORD_BYTES;
  set_stage_checked(touching, 65535, 0, "a clamped capacity ending at the ring");
  run_clean_frame("staging ending at the ring", count);
  set_stage_checked(ring_end, 1024, 0, "staging from the end of the ring");
  run_clean_frame("staging from the end of the ring", count);
  set_stage_checked(base_end, 1024, 0, "staging from the end of the octave 1 base");
  run_clean_frame("staging from the end of the octave 1 base", count);
  set_stage_checked(base_addr[2], 1024, 0, "staging on the octave 2 base with two octaves");
  run_clean_frame("staging on an unused base", count);
  set_stage_checked(in_end, 1024, 0, "staging from the end of the input");
  run_clean_frame("staging from the end of the input", count);
endtask

function automatic longint ring_base_of_staged();
  return staged_addr(int'(REG_RING_BASE_LO));
endfunction

// CLOCKS PER MERGED RECORD
// Memory latency from 32 to 96 clocks, 64 on average, on every burst.
task automatic test_perf_merge();
  logic [31:0] cycles, jobs, staged_out;
  real per_record;
  int  count;
  u_mem.traffic = '{ready_percent: 100, latency_min: 32, latency_max: 96, gap_percent: 0};
  program_frame("cloud_1024x256", "low_contrast", 0, 256, 0, 1, 0, count);
  expect_model_records();
  apb_write(REG_INT_ENABLE, IRQ_DONE);
  start_frame();
  host_on = 1;
  wait_done("merge perf frame");
  check_clean_end(count);

  reg_read(REG_CNT_MERGE_CYCLES, cycles);
  reg_read(REG_CNT_RECORD_JOBS, jobs);
  reg_read(REG_CNT_DROP_STAGE, staged_out);
  check(jobs - staged_out >= 100, $sformatf(
        "%0d merged records, too few to measure", jobs - staged_out));
  check(cycles > 0, "CNT_MERGE_CYCLES counted the merge");
  per_record = jobs == staged_out ? 0.0 : real'(cycles) / real'(jobs - staged_out);
  $display(
      "perf-merge: %0s %0d / %0d = %.2f clocks per merged record at a mean read latency of %.1f clocks",
      "c_m = CNT_MERGE_CYCLES / (CNT_RECORD_JOBS - CNT_DROP_STAGE) =", cycles, jobs - staged_out,
      per_record, u_mem.mean_read_latency());
  $display("perf-merge: %0d stripes of %0d over a %0dx%0d pass, %0d staging reads",
           (frame_w + frame_stripe - 1) / frame_stripe, frame_stripe, frame_w, frame_h,
           u_check.stage_reads);
endtask
