// FRAME-END COPIES WITH A HELD START
// Frame 1 drops most of its records into a ring of 6 that the host never
// reads, and a second START is held while it runs. The held frame begins in
// the clock DONE is set and clears the counters, so the counts of frame 1
// can only be read from the copies. Frame 2 runs with BUDGET 4 into the
// full ring, so every one of its records is dropped and its copies differ
// from those of frame 1.
task automatic test_copies();
  string scene = "dense_128x64";
  int stripe = 64, ring = 6, held_after = 500, budget = 4, count, code;
  counter_set_t model_first, model_second, seen, again, counters, after_frame;
  logic [31:0] status;
  longint lowest, highest;
  void'($value$plusargs("SCENE=%s", scene));
  void'($value$plusargs("STRIPE=%d", stripe));
  void'($value$plusargs("RING=%d", ring));
  void'($value$plusargs("HELD_AFTER=%d", held_after));

  // The host takes nothing until both frames have ended.
  skr_model_set_idle_host(1);
  read_copies(seen);
  take_model_copies(model_first);
  compare_counter_sets(seen, model_first, 1, "copy after reset");

  program_frame(scene, "one_octave", 0, stripe, 0, 1, ring, count);
  expect_model_records();
  take_model_copies(model_first);
  check(model_first[counter_index(REG_CNT_DROP_RING_FULL)] > 0 &&
          model_first[counter_index(REG_CNT_RECORD_JOBS)] > 0,
        "the model drops records of frame 1 for a full ring");

  // frame 1, and a start held behind it
  apb_write(REG_INT_ENABLE, IRQ_DONE);
  start_frame();
  repeat (held_after) @(posedge clk);
  start_held = 1;
  apb_write(REG_CTRL, 1 << CTRL_START);
  expect_reg(REG_STATUS, 1 << STATUS_BUSY | 1 << STATUS_HELD, 32'h7, "STATUS with a held start");
  write_staged(REG_BUDGET, budget);
  code = skr_model_run(int'(DESC_EN), int'(BUDGET_EN));
  check_equal(code, 0, "model code of frame 2");
  take_model_copies(model_second);
  check(model_second[counter_index(REG_CNT_RECORD_JOBS)] !=
          model_first[counter_index(REG_CNT_RECORD_JOBS)],
        "frames 1 and 2 give different record counts");
  $display("%0s: frame 1 %0d record jobs, %0d dropped for a full ring, frame 2 %0d record jobs",
           test_name, model_first[counter_index(REG_CNT_RECORD_JOBS)],
           model_first[counter_index(REG_CNT_DROP_RING_FULL)],
           model_second[counter_index(REG_CNT_RECORD_JOBS)]);

  // copies of frame 1, read as soon as o_irq rises
  wait_done("frame 1");
  lowest  = u_mem.first_ar_cycle >= 0 ? done_cycle - u_mem.first_ar_cycle - 4 : 0;
  highest = done_cycle - start_cycle + 2;
  start_cycle = u_mem.cycle;
  u_mem.restart_counts();
  read_copies(seen);
  compare_counter_sets(seen, model_first, 0, "copy of frame 1 against the model");
  check(longint'(seen[counter_index(REG_CNT_CYCLES)]) >= lowest &&
          longint'(seen[counter_index(REG_CNT_CYCLES)]) <= highest,
        $sformatf("LAST_CNT_CYCLES of frame 1 %0d outside [%0d, %0d]",
                  seen[counter_index(REG_CNT_CYCLES)], lowest, highest));
  foreach (seen[index])
    if (!counter_known(index) && index != counter_index(REG_CNT_CYCLES))
      check(seen[index] > 0 && seen[index] <= seen[counter_index(REG_CNT_CYCLES)],
            $sformatf("clock counter copy 0x%03h of frame 1: %0d, outside 1 to LAST_CNT_CYCLES",
                      int'(REG_CNT_CANDIDATES) + COPY_OFFSET + 4 * index, seen[index]));
  $display("%0s: frame 1 copies read: LAST_CNT_RECORD_JOBS %0d, LAST_CNT_DROP_RING_FULL %0d",
           test_name, seen[counter_index(REG_CNT_RECORD_JOBS)],
           seen[counter_index(REG_CNT_DROP_RING_FULL)]);

  // frame 2 has begun and leaves the copies alone while it runs
  start_held = 0;
  apb_write(REG_INT_STATUS, IRQ_DONE);
  expect_reg(REG_STATUS, 1 << STATUS_BUSY, 32'h7, "STATUS once the held start began");
  wait_reads(40);
  read_copies(again);
  compare_counter_sets(again, seen, 1, "copy of frame 1 while frame 2 runs");
  reg_read(REG_STATUS, status);
  check(status[STATUS_BUSY], "frame 2 still running after the second read of the copies");

  // frame 2
  wait_done("frame 2");
  read_copies(seen);
  read_counter_set(int'(REG_CNT_CANDIDATES), counters);
  compare_counter_sets(seen, model_second, 0, "copy of frame 2 against the model");
  compare_counter_sets(seen, counters, 1, "copy of frame 2 against its counter");
  check_counters(0);
  expect_reg(REG_ERR_INFO, 0, '1, "ERR_INFO after frame 2");

  // a refused start and an abort while idle
  after_frame = seen;
  clear_interrupts();
  write_staged(REG_FRAME_SIZE, 72 | frame_h << 16);
  check_equal(skr_model_run(int'(DESC_EN), int'(BUDGET_EN)), 1, "model code of the refused start");
  take_model_copies(again);
  compare_counter_sets(again, model_second, 1, "model copy after a refused start");
  apb_write(REG_CTRL, 1 << CTRL_START);
  repeat (20) @(posedge clk);
  expect_reg(REG_STATUS, 1 << 16, 32'h00FF_0007, "STATUS after the refused start");
  expect_reg(REG_ERR_INFO, 1 << ERR_CFG, '1, "ERR_INFO after the refused start");
  read_copies(seen);
  compare_counter_sets(seen, after_frame, 1, "copy after a refused start");
  read_counter_set(int'(REG_CNT_CANDIDATES), seen);
  compare_counter_sets(seen, counters, 1, "counter after a refused start");
  clear_interrupts();
  apb_write(REG_CTRL, 1 << CTRL_ABORT);
  repeat (20) @(posedge clk);
  expect_reg(REG_INT_STATUS, 0, '1, "INT_STATUS after an abort while idle");
  expect_reg(REG_ERR_INFO, 0, '1, "ERR_INFO after an abort while idle");
  read_copies(seen);
  compare_counter_sets(seen, after_frame, 1, "copy after an abort while idle");
  read_counter_set(int'(REG_CNT_CANDIDATES), seen);
  compare_counter_sets(seen, counters, 1, "counter after an abort while idle");

  // only the first records of frame 1 reached the ring
  host_drain();
  check_equal(records_taken,
              model_first[counter_index(REG_CNT_RECORDS)] +
                model_second[counter_index(REG_CNT_RECORDS)],
              "records taken against the model's CNT_RECORDS");
  check_equal(expected_taken, records_taken, "records matched in order");
  expect_reg(REG_RING_WR, host_read, '1, "RING_WR");
endtask
