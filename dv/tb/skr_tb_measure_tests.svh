// KEYPOINT PATH COST
// c_kp is CNT_KP_CYCLES over CNT_RECORD_JOBS. Each orientation peak is a
// keypoint of its own, so the cost is counted per record. Keypoints without
// a peak add clocks and no record.
localparam real KP_CLOCKS_TARGET = 160.0;

task automatic test_perf_kp();
  string scene = "dense_1024x256", settings = "one_octave", label = "perf-kp";
  int stripe = 512, octaves = 1, count;
  logic [31:0] kp_cycles, jobs, records, oriented, no_peak, cycles, front_cycles, merge_cycles;
  real per_job, per_record, per_keypoint;
  bit budget_bound;

  void'($value$plusargs("SCENE=%s", scene));
  void'($value$plusargs("SETTINGS=%s", settings));
  void'($value$plusargs("STRIPE=%d", stripe));
  void'($value$plusargs("OCTAVES=%d", octaves));
  void'($value$plusargs("LABEL=%s", label));
  set_traffic("perf");
  program_frame(scene, settings, 0, stripe, 0, octaves, 0, count);
  budget_bound = skr_model_counter(int'(REG_CNT_DROP_BUDGET)) > 0;
  expect_model_records();
  apb_write(REG_INT_ENABLE, IRQ_DONE);
  start_frame();
  host_on = 1;
  wait_done("keypoint-bound frame");
  check_clean_end(count);

  reg_read(REG_CNT_KP_CYCLES, kp_cycles);
  reg_read(REG_CNT_RECORD_JOBS, jobs);
  reg_read(REG_CNT_RECORDS, records);
  reg_read(REG_CNT_ORIENTED, oriented);
  reg_read(REG_CNT_DROP_NO_PEAK, no_peak);
  reg_read(REG_CNT_CYCLES, cycles);
  reg_read(REG_CNT_FRONT_CYCLES, front_cycles);
  reg_read(REG_CNT_MERGE_CYCLES, merge_cycles);
  check(jobs > 0 && kp_cycles > 0, $sformatf(
        "no keypoint work to measure: CNT_RECORD_JOBS %0d, CNT_KP_CYCLES %0d", jobs, kp_cycles));
  if (jobs == 0 || kp_cycles == 0) finish_run();
  per_job = real'(kp_cycles) / real'(jobs);
  per_record = records == 0 ? 0.0 : real'(kp_cycles) / real'(records);
  per_keypoint = real'(kp_cycles) / real'(oriented + no_peak);

  $display(
      "%0s: %0s %0dx%0d, stripe %0d, %0d octave(s), %0d keypoints oriented, %0d without a peak",
      label, scene, frame_w, frame_h, stripe, frame_octaves, oriented, no_peak);
  $display("%0s: keypoint path busy %0d clocks, front %0d clocks, frame %0d clocks, merge %0d clocks",
           label, kp_cycles, front_cycles, cycles, merge_cycles);
  $display(
      "%0s: c_kp = CNT_KP_CYCLES / CNT_RECORD_JOBS = %0d / %0d = %.1f clocks per record (target at most %.0f)",
      label, kp_cycles, jobs, per_job, KP_CLOCKS_TARGET);
  $display("%0s: CNT_KP_CYCLES / CNT_RECORDS = %0d / %0d = %.1f clocks per written record", label,
           kp_cycles, records, per_record);
  $display("%0s: CNT_KP_CYCLES / keypoints oriented or without a peak = %.1f clocks per keypoint",
           label, per_keypoint);
  $display("%0s: CNT_CYCLES / CNT_RECORD_JOBS = %0d / %0d = %.1f frame clocks per record", label,
           cycles, jobs, real'(cycles) / real'(jobs));
  if (budget_bound)
    check(skr_model_counter(int'(REG_CNT_DROP_BUDGET)) > int'(oriented), $sformatf(
          "budget-bound: the selector drops %0d keypoints and keeps %0d",
          skr_model_counter(
              int'(REG_CNT_DROP_BUDGET)
          ),
          oriented
          ));
  // The keypoint path has no work in the merge phase, which follows the pass.
  else
    check(10 * longint'(kp_cycles) >= 9 * (longint'(cycles) - longint'(merge_cycles)), $sformatf(
          "keypoint-bound: the keypoint path is busy %0d of the %0d clocks before the merge, under 90 percent",
          kp_cycles,
          cycles - merge_cycles
          ));
  check(per_job <= KP_CLOCKS_TARGET, $sformatf(
        "%.1f clocks per record above the target of %.0f", per_job, KP_CLOCKS_TARGET));
  check(records == 0 || per_record <= KP_CLOCKS_TARGET, $sformatf(
        "%.1f clocks per written record above the target of %.0f", per_record, KP_CLOCKS_TARGET));
endtask

// RECORDS FOR THE ACCURACY CHECK
// A frame at the settings of the accuracy script. The host writes every
// record it takes to +DUMP, one line of hexadecimal words a record.
task automatic test_dump();
  string scene = "checker_64x64", settings = "standard", path = "";
  int stripe = 256, width, height, maxval, count;

  void'($value$plusargs("SCENE=%s", scene));
  void'($value$plusargs("SETTINGS=%s", settings));
  void'($value$plusargs("STRIPE=%d", stripe));
  void'($value$plusargs("DUMP=%s", path));
  width = scene_width({cases_dir, "/", scene, ".pgm"}, height, maxval);
  check(width > 0, {"cannot read the header of ", scene});
  dump_file = path.len() > 0 ? $fopen(path, "w") : 0;
  check(dump_file != 0, {"cannot open the dump file ", path});
  if (width <= 0 || dump_file == 0) finish_run();

  program_frame(scene, settings, maxval > 255, stripe, 0, 0, 0, count);
  expect_model_records();
  apb_write(REG_INT_ENABLE, IRQ_DONE);
  start_frame();
  host_on = 1;
  wait_done("frame for the accuracy check");
  check_clean_end(count);
  $fclose(dump_file);
  dump_file = 0;
  $display("%0s: %0d records written to %0s", test_name, records_taken, path);
endtask
