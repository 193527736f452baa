// Map buffer against the broadcast order, with a credit-limited beat source and random runs.
module tb_skr_match_map;

  import skr_match_pkg::*;

  localparam int RUN_CLOCKS = 400000;  // watchdog of one run
  localparam int ERROR_PRINTS = 30;
  localparam int NUM_PE = 64;

  // SIGNALS
  logic   clk;
  logic   rst_n;
  job_t   job;
  logic   flush;
  logic   mbeat_valid;
  beat_t  mbeat_data;
  logic   map_pop;
  logic   run_start;
  pass_t  run_pass;
  logic   map_halt;
  bcast_t bcast;
  logic   run_done;
  logic   cnt_run;
  logic   cnt_beat;

  skr_match_map u_dut (
      .i_clk        (clk),
      .i_rst_n      (rst_n),
      .i_job        (job),
      .i_flush      (flush),
      .i_mbeat_valid(mbeat_valid),
      .i_mbeat_data (mbeat_data),
      .o_map_pop    (map_pop),
      .i_run_start  (run_start),
      .i_run_pass   (run_pass),
      .i_map_halt   (map_halt),
      .o_run_done   (run_done),
      .o_bcast      (bcast),
      .o_cnt_run    (cnt_run),
      .o_cnt_beat   (cnt_beat)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  int errors = 0;
  int now = 0;

  always @(posedge clk) now <= now + 1;

  function automatic void fail(string text);
    errors++;
    if (errors <= ERROR_PRINTS) $display("tb_skr_match_map: ERROR at clock %0d: %s", now, text);
  endfunction

  // Every beat carries its job, pass, entry and beat, and a hash of them.
  int job_index;

  function automatic beat_t map_beat(int job_id, int pass, int entry, int beat);
    int unsigned hash;
    hash = 32'h9E37_79B9 * (job_id + 1) ^ 32'h85EB_CA6B * (pass + 3) ^ 32'hC2B2_AE35 * (entry + 7) ^
        32'h27D4_EB2F * (beat + 11);
    return {32'(job_id * 256 + pass), 32'(entry), 32'(beat), hash};
  endfunction

  // BEAT SOURCE
  // Pushes the beats of every pass in order, within the credits of the FIFO.
  int source_rate;
  int source_passes;
  int map_count;
  int pushed;
  int popped;

  always @(posedge clk) begin
    int beats_per_pass;
    beats_per_pass = map_count * DESC_BEATS;
    if (!rst_n || flush) begin
      mbeat_valid <= 1'b0;
      pushed <= 0;
      popped <= 0;
    end else begin
      int credits;
      popped <= popped + int'(map_pop);
      credits = MAP_FIFO_BEATS - pushed + popped;
      mbeat_valid <= 1'b0;
      if (credits > 0 && pushed < source_passes * beats_per_pass && $urandom_range(
              99
          ) < source_rate) begin
        int pass;
        int rest;
        pass = pushed / beats_per_pass;
        rest = pushed % beats_per_pass;
        mbeat_valid <= 1'b1;
        mbeat_data <= map_beat(job_index, pass, rest / DESC_BEATS, rest % DESC_BEATS);
        pushed <= pushed + 1;
      end
    end
  end

  // BROADCAST CHECK
  // The expected next beat of the running pass, in the order entry, slot, beat.
  int run_index;
  int run_rows;
  int run_queries;
  int next_entry;
  int next_slot;
  int next_beat;
  int run_start_at;
  int last_bcast_at;
  int first_bcast_at;
  int beats_seen;
  int bubbles;
  int run_clocks;
  int cnt_beats;
  int done_at;
  bit halted;
  int halted_at;

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      beats_seen <= 0;
      bubbles <= 0;
      run_clocks <= 0;
      cnt_beats <= 0;
      done_at <= -1;
    end else begin
      run_clocks <= run_clocks + int'(cnt_run);
      cnt_beats  <= cnt_beats + int'(cnt_beat);
      if (run_done) begin
        if (done_at >= 0) fail("second run done in one run");
        done_at <= now;
        if (now != last_bcast_at + 1)
          fail($sformatf("run done at %0d, last beat broadcast at %0d", now, last_bcast_at));
      end
      if (bcast.valid) begin
        beat_t expect_data;
        bit expect_last;
        if (halted && now > halted_at) fail("beat broadcast after the halt");
        if (beats_seen == 0) first_bcast_at <= now;
        else if (now != last_bcast_at + 1) bubbles <= bubbles + now - last_bcast_at - 1;
        expect_data = map_beat(job_index, run_index, next_entry, next_beat);
        expect_last = (next_entry == map_count - 1) && (next_slot == run_rows - 1) &&
            (next_beat == DESC_BEATS - 1);
        if (next_entry >= map_count) fail("beat broadcast past the last entry of the run");
        if (bcast.data != expect_data || int'(bcast.entry) != next_entry ||
            int'(bcast.slot) != next_slot || int'(bcast.beat) != next_beat)
          fail($sformatf(
               "pass %0d broadcast entry %0d slot %0d beat %0d (data of entry %0d beat %0d), expected entry %0d slot %0d beat %0d",
               run_index,
               bcast.entry,
               bcast.slot,
               bcast.beat,
               bcast.data[95:64],
               bcast.data[63:32],
               next_entry,
               next_slot,
               next_beat
               ));
        if (bcast.first != (next_entry == 0) || bcast.last != expect_last)
          fail($sformatf(
               "entry %0d slot %0d beat %0d with first %0d last %0d",
               next_entry,
               next_slot,
               next_beat,
               bcast.first,
               bcast.last
               ));
        if (int'(bcast.rows) != run_rows || int'(bcast.queries) != run_queries)
          fail("rows or queries differ from the running pass");
        beats_seen <= beats_seen + 1;
        last_bcast_at <= now;
        if (next_beat == DESC_BEATS - 1) begin
          next_beat <= 0;
          if (next_slot == run_rows - 1) begin
            next_slot  <= 0;
            next_entry <= next_entry + 1;
          end else begin
            next_slot <= next_slot + 1;
          end
        end else begin
          next_beat <= next_beat + 1;
        end
      end
    end
  end

  // RUNS
  task automatic wait_clocks(int clocks);
    repeat (clocks) @(posedge clk);
  endtask

  // Runs one pass and checks its counts. A halt in mid-run ends it early.
  task automatic run_one(int pass, int rows, bit expect_full_rate, int halt_after);
    int start;
    int expect_beats;
    @(negedge clk);
    run_index = pass;
    run_rows = rows;
    run_queries = (rows - 1) * NUM_PE + $urandom_range(1, NUM_PE);
    next_entry = 0;
    next_slot = 0;
    next_beat = 0;
    beats_seen = 0;
    bubbles = 0;
    run_clocks = 0;
    cnt_beats = 0;
    done_at = -1;
    run_pass = '0;
    run_pass.index = pass_index_t'(pass);
    run_pass.rows = ROWS_W'(rows);
    run_pass.queries = PASS_QUERIES_W'(run_queries);
    run_start = 1'b1;
    start = now;
    run_start_at = now;
    @(negedge clk);
    run_start = 1'b0;
    expect_beats = map_count * DESC_BEATS * rows;

    if (halt_after >= 0) begin
      wait_clocks(halt_after);
      @(negedge clk);
      map_halt = 1'b1;
      halted = 1'b1;
      halted_at = now;
      wait_clocks(20);
      if (done_at >= 0 && beats_seen != expect_beats) fail("run done after a halt");
      // Counting stops with the halt, or earlier with the run's last beat.
      begin
        int end_at;
        end_at = (beats_seen == expect_beats) ? last_bcast_at : halted_at;
        if (run_clocks != ((beats_seen == 0) ? 0 : end_at - first_bcast_at + 1))
          fail($sformatf(
               "%0d run clocks counted up to a halt at %0d, first beat at %0d",
               run_clocks,
               halted_at,
               first_bcast_at
               ));
      end
      return;
    end

    while (done_at < 0 && now - start < RUN_CLOCKS) @(posedge clk);
    wait_clocks(2);
    if (done_at < 0) fail($sformatf("pass %0d never ended", pass));
    if (beats_seen != expect_beats)
      fail($sformatf("pass %0d broadcast %0d beats, expected %0d", pass, beats_seen, expect_beats));
    if (cnt_beats != beats_seen)
      fail($sformatf("%0d beats counted, %0d broadcast", cnt_beats, beats_seen));
    // The run phase lasts from the clock of the first beat to the clock of the last.
    if (run_clocks != last_bcast_at - first_bcast_at + 1)
      fail($sformatf(
           "%0d run clocks counted, the run lasted %0d",
           run_clocks,
           last_bcast_at - first_bcast_at + 1
           ));
    if (expect_full_rate && bubbles != 0)
      fail($sformatf("%0d bubbles in a pass of one slot row with the FIFO never empty", bubbles));
    if (expect_full_rate) begin
      $display("tb_skr_match_map: full-rate pass of %0d entries, first beat %0d clocks after start",
               map_count, first_bcast_at - run_start_at);
    end
  endtask

  task automatic new_job(int entries, int passes, int rate);
    @(negedge clk);
    flush = 1'b1;
    map_halt = 1'b0;
    halted = 1'b0;
    @(negedge clk);
    flush = 1'b0;
    job_index++;
    map_count = entries;
    job = '0;
    job.map_count = entry_index_t'(entries);
    source_passes = passes;
    source_rate = rate;
  endtask

  int passed_jobs = 0;
  int failed_jobs = 0;

  task automatic finish_job(string name);
    static int errors_before = 0;
    if (errors == errors_before) passed_jobs++;
    else failed_jobs++;
    $display("tb_skr_match_map: job %s, %0d entries: %s", name, map_count,
             (errors == errors_before) ? "pass" : "FAIL");
    errors_before = errors;
  endtask

  // TESTS
  int random_jobs;
  int seed;

  initial begin
    if (!$value$plusargs("JOBS=%d", random_jobs)) random_jobs = 20;
    if ($value$plusargs("SEED=%d", seed)) void'($urandom(seed));
    rst_n = 1'b0;
    flush = 1'b0;
    run_start = 1'b0;
    run_pass = '0;
    map_halt = 1'b0;
    halted = 1'b0;
    job = '0;
    job_index = 0;
    map_count = 2;
    source_passes = 0;
    source_rate = 0;
    wait_clocks(5);
    @(negedge clk);
    rst_n = 1'b1;
    wait_clocks(2);

    // One slot row at the full rate, with the next pass's beats behind
    new_job(300, 3, 100);
    wait_clocks(200);
    run_one(0, 1, 1'b1, -1);
    run_one(1, 1, 1'b1, -1);
    run_one(2, 8, 1'b0, -1);
    finish_job("one_row_full_rate");

    // Two entries, the smallest map, in every row count
    new_job(2, 8, 100);
    for (int pass = 0; pass < 8; pass++) run_one(pass, pass + 1, 1'b0, -1);
    finish_job("two_entries");

    // A slow source, so the run waits on the FIFO
    new_job(50, 2, 20);
    run_one(0, 1, 1'b0, -1);
    run_one(1, 3, 1'b0, -1);
    finish_job("slow_source");

    // Halt in mid-run, then a job from nothing
    new_job(40, 2, 70);
    run_one(0, 2, 1'b0, 300);
    finish_job("halt");
    new_job(10, 1, 100);
    run_one(0, 4, 1'b0, -1);
    finish_job("after_halt");

    for (int index = 0; index < random_jobs; index++) begin
      int passes;
      new_job($urandom_range(2, 60), $urandom_range(1, 4), $urandom_range(10, 100));
      passes = source_passes;
      for (int pass = 0; pass < passes; pass++) begin
        wait_clocks($urandom_range(0, 30));
        run_one(pass, $urandom_range(1, 8), 1'b0, ($urandom_range(7) == 0) ? $urandom_range(0, 400
                ) : -1);
        if (halted) break;
      end
      finish_job($sformatf("random_%0d", index));
    end

    $display("tb_skr_match_map: %0d passed, %0d failed", passed_jobs, failed_jobs);
    if (failed_jobs != 0 || errors != 0) $error("tb_skr_match_map: %0d errors", errors);
    $finish;
  end

endmodule
