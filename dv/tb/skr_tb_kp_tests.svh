// MODEL RECORDS
function automatic int record_peak(int index);
  return (skr_model_record_word(index, 3) >> 16) & 'hFF;
endfunction

// First record of a keypoint with exactly the given number of peaks, not
// counting one that begins at record 0, or -1. With last set, the last such
// keypoint of the frame.
function automatic int find_peak_keypoint(int count, int peaks, bit last);
  int found = -1;
  int index = 0;
  while (index < count) begin
    int run = 1;
    while (index + run < count && record_peak(index + run) == run) run++;
    if (run == peaks && index > 0) begin
      found = index;
      if (!last) break;
    end
    index += run;
  end
  return found;
endfunction

// Every counter that the model predicts, but for two whose values depend on
// the ring.
task automatic expect_model_counters(input int skip_a, input int skip_b);
  for (int offset = int'(REG_CNT_CANDIDATES); offset <= int'(REG_CNT_KP_CYCLES); offset += 4)
    if (skr_model_counter_known(offset) != 0 && offset != skip_a && offset != skip_b)
      expect_reg(12'(offset), skr_model_counter(offset), '1, $sformatf(
                 "counter 0x%03h against the model", offset));
endtask

function automatic int ring_write_bursts(longint base, int size);
  int bursts = 0;
  foreach (aw_log[index])
  if (aw_log[index].addr >= base && aw_log[index].addr < base + longint'(size) * RECORD_BYTES)
    bursts++;
  return bursts;
endfunction

// FOUR PEAKS INTO A NEARLY FULL RING
// The ring is sized so that exactly one slot is free when the first record
// of a keypoint with four peaks is issued. The host takes nothing during the
// frame, so that record fills the ring and every later one is dropped.
task automatic test_peaks_ring_full();
  string scene = "checker_64x64", settings = "one_octave";
  int stripe = 64, octaves = 0, peaks = 4;
  int count, first, ring, kept;
  bit last = $test$plusargs("LAST_KEYPOINT");
  void'($value$plusargs("SCENE=%s", scene));
  void'($value$plusargs("SETTINGS=%s", settings));
  void'($value$plusargs("STRIPE=%d", stripe));
  void'($value$plusargs("OCTAVES=%d", octaves));
  void'($value$plusargs("PEAKS=%d", peaks));

  program_frame(scene, settings, 0, stripe, 0, octaves, 0, count);
  first = find_peak_keypoint(count, peaks, last);
  check(first > 0, $sformatf("the model gives a keypoint of %0d peaks after record 0", peaks));
  if (first <= 0) finish_run();
  ring = first + 2;
  kept = first + 1;
  set_ring(RING_ADDR, ring);
  $display("%0s: keypoint of %0d peaks at records %0d to %0d of %0d, ring of %0d records",
           test_name, peaks, first, first + peaks - 1, count, ring);

  expect_model_records();
  apb_write(REG_INT_ENABLE, IRQ_DONE);
  aw_log.delete();
  start_frame();
  wait_done("frame into a ring one record from full");

  // Only the first peak fits.
  check_equal(ring_write_bursts(ring_base, ring), ring_burst_count(ring_base, ring, 0, kept),
              "write bursts into the ring");
  expect_reg(REG_RING_WR, kept, '1, "RING_WR with the ring full");
  expect_reg(REG_CNT_RECORDS, kept, '1, "CNT_RECORDS with the ring full");
  expect_reg(REG_CNT_DROP_RING_FULL, count - kept, '1, "CNT_DROP_RING_FULL");
  expect_reg(REG_CNT_RECORD_JOBS, count, '1, "CNT_RECORD_JOBS");
  expect_model_counters(int'(REG_CNT_RECORDS), int'(REG_CNT_DROP_RING_FULL));
  check_counters(1);

  host_drain();
  check_equal(records_taken, kept, "records taken by the host");
  check_equal(expected_taken, kept, "records matched in order, the last one peak 0");
  expect_reg(REG_STATUS, 0, 32'h0000_0007, "STATUS idle");
  expect_reg(REG_INT_STATUS, IRQ_DONE, '1, "INT_STATUS");
  expect_reg(REG_ERR_INFO, 0, '1, "ERR_INFO");
  check_bases();
endtask

// BUILD WITHOUT THE BUDGET SELECTOR
// BUDGET is nonzero and must be ignored, so the tile cap applies. The model
// is asked for the selector's outcome first, to be sure the two differ.
task automatic test_budget_off();
  string scene = "dense_128x64", settings = "budget4", traffic = "random";
  int stripe = 64, octaves = 1, count, selected_count, selected_drops;

  void'($value$plusargs("SCENE=%s", scene));
  void'($value$plusargs("SETTINGS=%s", settings));
  void'($value$plusargs("STRIPE=%d", stripe));
  void'($value$plusargs("OCTAVES=%d", octaves));
  check(!BUDGET_EN, "the test needs the build with BUDGET_EN 0");
  expect_reg(REG_BUILD, skr_model_build(int'(DESC_EN), 0), '1, "BUILD without the selector");

  program_frame(scene, settings, 0, stripe, 0, octaves, 0, count);
  check(staged_regs.exists(int'(REG_BUDGET)) && staged_regs[int'(REG_BUDGET)][3:0] != 0,
        "the settings hold a nonzero BUDGET");
  check_equal(skr_model_run(int'(DESC_EN), 1), 0, "model code with the selector");
  selected_count = skr_model_record_count();
  selected_drops = skr_model_counter(int'(REG_CNT_DROP_BUDGET));
  check_equal(skr_model_run(int'(DESC_EN), 0), 0, "model code without the selector");
  check_equal(skr_model_record_count(), count, "model records without the selector");
  check(selected_drops > 0 && selected_count != count, $sformatf(
        "the selector would keep %0d records and drop %0d keypoints, the tile cap %0d records",
        selected_count,
        selected_drops,
        count
        ));
  check(skr_model_counter(int'(REG_CNT_DROP_TILE_CAP)) > 0, "the tile cap drops keypoints");
  $display("%0s: %0d records with the tile cap, %0d if the selector were built", test_name, count,
           selected_count);

  expect_model_records();
  apb_write(REG_INT_ENABLE, IRQ_DONE);
  start_frame();
  host_on = 1;
  wait_done("frame without the selector");
  check_clean_end(count);
  expect_reg(REG_CNT_DROP_BUDGET, 0, '1, "CNT_DROP_BUDGET without the selector");
endtask
