// Smoke test of the PE array against nearest pairs computed by brute force in the testbench.
module tb_skr_match_array_smoke;
  import skr_match_pkg::*;

  parameter int unsigned NUM_PE = 8;
  parameter int unsigned NUM_SLOTS = 2;

  localparam int unsigned PASS_MAX = NUM_PE * NUM_SLOTS;
  localparam int unsigned TIMEOUT_CLOCKS = 2_000_000;

  // DUT
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic flush = 1'b0;
  bcast_t bcast;
  store_wr_t store_wr;
  logic drain_valid;
  drain_t drain;
  logic drain_ready = 1'b0;
  logic drain_taken;

  always #1 clk = ~clk;

  skr_match_array #(
      .NUM_PE   (NUM_PE),
      .NUM_SLOTS(NUM_SLOTS)
  ) dut (
      .i_clk        (clk),
      .i_rst_n      (rst_n),
      .i_flush      (flush),
      .i_bcast      (bcast),
      .i_store_wr   (store_wr),
      .o_drain_valid(drain_valid),
      .o_drain      (drain),
      .i_drain_ready(drain_ready),
      .o_drain_taken(drain_taken)
  );

  // JOB DATA
  typedef logic [7:0] desc_t[DESC_BYTES];
  desc_t map_data  [];
  desc_t query_data[];

  typedef struct {
    nn_t  nn;
    logic last;
    int   query;
  } expect_t;
  expect_t expected[$];

  int errors = 0;
  int checked = 0;
  int matched = 0;
  int taken_count = 0;
  int ready_percent = 100;
  int bubble_percent = 0;
  longint clock_count = 0;

  // REFERENCE
  function automatic int unsigned distance(int query, int entry);
    int unsigned sum = 0;
    for (int k = 0; k < DESC_BYTES; k++) begin
      int diff = int'(query_data[query][k]) - int'(map_data[entry][k]);
      sum += int'(diff * diff);
    end
    return sum;
  endfunction

  function automatic nn_t nearest(int query);
    nn_t result = '0;
    bit  have_best = 1'b0;
    bit  have_second = 1'b0;
    for (int entry = 0; entry < map_data.size(); entry++) begin
      int unsigned value = distance(query, entry);
      if (!have_best || value < result.best_dist) begin
        result.second_index = result.best_index;
        result.second_dist = result.best_dist;
        have_second = have_best;
        result.best_index = entry_index_t'(entry);
        result.best_dist = dist_t'(value);
        have_best = 1'b1;
      end else if (!have_second || value < result.second_dist) begin
        result.second_index = entry_index_t'(entry);
        result.second_dist = dist_t'(value);
        have_second = 1'b1;
      end
    end
    return result;
  endfunction

  // DATA SETS
  // A small alphabet makes many equal distances, so the tie rule is exercised.
  task automatic make_job(int queries, int entries, int alphabet);
    map_data   = new[entries];
    query_data = new[queries];
    for (int entry = 0; entry < entries; entry++) begin
      for (int k = 0; k < DESC_BYTES; k++) map_data[entry][k] = 8'($urandom_range(0, alphabet - 1));
    end
    for (int query = 0; query < queries; query++) begin
      for (int k = 0; k < DESC_BYTES; k++)
      query_data[query][k] = 8'($urandom_range(0, alphabet - 1));
    end
    if (entries > 6) begin
      map_data[5] = map_data[2];
      map_data[entries-1] = map_data[1];
    end
    if (queries > 3) begin
      query_data[1] = map_data[entries-1];
      for (int k = 0; k < DESC_BYTES; k++) begin
        query_data[2][k] = 8'd0;
        map_data[0][k]   = 8'd255;
      end
    end
  endtask

  task automatic expect_job();
    for (int query = 0; query < query_data.size(); query++) begin
      expect_t item;
      item.nn = nearest(query);
      item.last = (query % PASS_MAX == PASS_MAX - 1) || (query == query_data.size() - 1);
      item.query = query;
      expected.push_back(item);
    end
  endtask

  // DRIVERS
  function automatic logic [AXI_DATA_W-1:0] query_beat(int query, int beat);
    logic [AXI_DATA_W-1:0] word = '0;
    for (int k = 0; k < BEAT_BYTES; k++) word[8*k+:8] = query_data[query][beat*BEAT_BYTES+k];
    return word;
  endfunction

  function automatic logic [AXI_DATA_W-1:0] map_beat(int entry, int beat);
    logic [AXI_DATA_W-1:0] word = '0;
    for (int k = 0; k < BEAT_BYTES; k++) word[8*k+:8] = map_data[entry][beat*BEAT_BYTES+k];
    return word;
  endfunction

  task automatic idle_clocks(int clocks);
    repeat (clocks) @(posedge clk);
  endtask

  // Writes the store words of a pass, each pair word once, an absent odd
  // query as zero.
  task automatic load_pass(int first, int count);
    int rows = (count + NUM_PE - 1) / NUM_PE;
    for (int slot = 0; slot < rows; slot++) begin
      for (int pair = 0; pair < NUM_PE / 2; pair++) begin
        int even = slot * NUM_PE + 2 * pair;
        if (even >= count) continue;
        for (int beat = 0; beat < DESC_BEATS; beat++) begin
          store_wr_t word;
          if ($urandom_range(0, 3) == 0) begin
            store_wr <= '0;
            idle_clocks($urandom_range(1, 2));
          end
          word.valid = 1'b1;
          word.pair = PAIR_W'(pair);
          word.addr = STORE_ADDR_W'(slot * DESC_BEATS + beat);
          word.data[AXI_DATA_W-1:0] = query_beat(first + even, beat);
          word.data[STORE_WORD_W-1:AXI_DATA_W] = (even + 1 < count) ?
              query_beat(first + even + 1, beat) : '0;
          store_wr <= word;
          @(posedge clk);
        end
      end
    end
    store_wr <= '0;
  endtask

  task automatic run_pass(int count, int bubbles, output bit stopped, input int stop_after = -1);
    int rows = (count + NUM_PE - 1) / NUM_PE;
    int entries = map_data.size();
    int beats = 0;
    bcast_t beat_word;
    stopped = 1'b0;
    for (int entry = 0; entry < entries; entry++) begin
      for (int slot = 0; slot < rows; slot++) begin
        for (int beat = 0; beat < DESC_BEATS; beat++) begin
          if (stop_after >= 0 && beats == stop_after) begin
            stopped = 1'b1;
            bcast <= '0;
            return;
          end
          while ($urandom_range(
              0, 99
          ) < bubbles) begin
            bcast_t bubble = '0;
            bubble.data = beat_t'({$urandom, $urandom, $urandom, $urandom});
            bcast <= bubble;
            @(posedge clk);
          end
          beat_word.valid = 1'b1;
          beat_word.data = map_beat(entry, beat);
          beat_word.entry = entry_index_t'(entry);
          beat_word.slot = SLOT_W'(slot);
          beat_word.beat = BEAT_INDEX_W'(beat);
          beat_word.first = (entry == 0);
          beat_word.last = (entry == entries - 1) && (slot == rows - 1) && (beat == DESC_BEATS - 1);
          beat_word.rows = ROWS_W'(rows);
          beat_word.queries = PASS_QUERIES_W'(count);
          bcast <= beat_word;
          @(posedge clk);
          beats++;
        end
      end
    end
    bcast <= '0;
  endtask

  // A job in passes, each run after the previous pass's rows are taken and
  // its own load is done, each load after the previous run's last beat.
  task automatic run_job(int bubbles);
    int queries = query_data.size();
    int passes = (queries + PASS_MAX - 1) / PASS_MAX;
    int taken_start = taken_count;
    bit stopped;
    expect_job();
    load_pass(0, (queries < PASS_MAX) ? queries : PASS_MAX);
    for (int pass = 0; pass < passes; pass++) begin
      int first = pass * PASS_MAX;
      int count = (queries - first < PASS_MAX) ? queries - first : PASS_MAX;
      if (pass > 0) wait (taken_count >= taken_start + pass);
      @(posedge clk);
      run_pass(count, bubbles, stopped);
      if (pass + 1 < passes) begin
        int next = first + PASS_MAX;
        load_pass(next, (queries - next < PASS_MAX) ? queries - next : PASS_MAX);
      end
    end
    wait (expected.size() == 0);
    wait (taken_count == taken_start + passes);
    idle_clocks(20);
  endtask

  task automatic flush_array();
    @(posedge clk);
    flush <= 1'b1;
    @(posedge clk);
    flush <= 1'b0;
    expected.delete();
    idle_clocks(4);
  endtask

  // MONITOR
  always @(posedge clk) begin
    clock_count <= clock_count + 1;
    drain_ready <= ($urandom_range(0, 99) < ready_percent);
    if (rst_n && !flush && drain_taken) taken_count <= taken_count + 1;
    if (rst_n && !flush && drain_valid && drain_ready) begin
      if (expected.size() == 0) begin
        $error("result with none expected: best %0d second %0d", drain.nn.best_index,
               drain.nn.second_index);
        errors++;
      end else begin
        expect_t item;
        item = expected.pop_front();
        if (drain.nn !== item.nn || drain.last !== item.last) begin
          $error(
              "query %0d: got best (%0d, %0d) second (%0d, %0d) last %0b, expected (%0d, %0d) (%0d, %0d) last %0b",
              item.query, drain.nn.best_index, drain.nn.best_dist, drain.nn.second_index,
              drain.nn.second_dist, drain.last, item.nn.best_index, item.nn.best_dist,
              item.nn.second_index, item.nn.second_dist, item.last);
          errors++;
        end else begin
          matched++;
        end
        checked++;
      end
    end
  end

  // Clocks from the first to the last result of one full pass drained with
  // the output always ready.
  longint first_clock;
  longint last_clock;
  int pass_results = 0;
  always @(posedge clk) begin
    if (rst_n && drain_valid && drain_ready) begin
      if (pass_results == 0) first_clock <= clock_count;
      pass_results <= drain.last ? 0 : pass_results + 1;
      if (drain.last) last_clock <= clock_count;
    end
  end

  // TESTS
  initial begin
    bit stopped;
    int seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    bcast = '0;
    store_wr = '0;
    idle_clocks(4);
    rst_n <= 1'b1;
    idle_clocks(2);

    // smallest job
    make_job(1, 2, 256);
    run_job(0);
    $display("job 1 done, %0d results checked", checked);

    // several passes, bubbles and a slow output
    ready_percent = 60;
    make_job(2 * PASS_MAX + 3, 20, 256);
    run_job(25);
    $display("job 2 done, %0d results checked", checked);

    // one slot row at the full rate
    ready_percent = 100;
    make_job(NUM_PE, 40, 256);
    run_job(0);
    $display("job 3 done, %0d results checked", checked);

    // many equal distances
    ready_percent = 80;
    make_job(PASS_MAX + 5, 30, 2);
    run_job(10);
    $display("job 4 done, %0d results checked", checked);

    // short runs against a slow output, so a run ends while the chain still
    // holds the last row of the pass before
    ready_percent = 15;
    make_job(3 * PASS_MAX - 1, 2, 256);
    run_job(0);
    $display("job 5 done, %0d results checked", checked);

    // one full pass drained at the full rate
    ready_percent = 100;
    make_job(PASS_MAX, 3, 256);
    run_job(0);
    $display("full pass of %0d results drained in %0d clocks", PASS_MAX,
             last_clock - first_clock + 1);
    if (last_clock - first_clock + 1 > PASS_MAX + NUM_SLOTS) begin
      $error("drain of a full pass took %0d clocks", last_clock - first_clock + 1);
      errors++;
    end

    // flush while a pass drains against a stalled output
    ready_percent = 0;
    make_job(PASS_MAX, 6, 256);
    expect_job();
    load_pass(0, PASS_MAX);
    @(posedge clk);
    run_pass(PASS_MAX, 0, stopped);
    idle_clocks(40);
    ready_percent = 30;
    idle_clocks(10);
    flush_array();
    ready_percent = 100;
    idle_clocks(50);

    // flush in the middle of a run
    make_job(PASS_MAX, 12, 256);
    load_pass(0, PASS_MAX);
    @(posedge clk);
    run_pass(PASS_MAX, 20, stopped, 8 * 5 + 3);
    flush_array();
    idle_clocks(30);
    $display("flushes done, %0d results checked", checked);

    // a job after the flushes
    ready_percent = 70;
    make_job(PASS_MAX + NUM_PE / 2 + 1, 17, 256);
    run_job(15);
    $display("job 6 done, %0d results checked", checked);

    $display("tb_skr_match_array_smoke: %0d passed, %0d failed", matched, errors);
    if (errors != 0 || checked == 0) $error("tb_skr_match_array_smoke: FAILED");
    $finish;
  end

  initial begin
    #(2 * TIMEOUT_CLOCKS);
    $error("tb_skr_match_array_smoke: FAILED, time-out");
    $finish;
  end

endmodule
