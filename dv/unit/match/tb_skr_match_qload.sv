// Matcher query loader against a model of the query store, with gaps, odd pass sizes and flushes.
module tb_skr_match_qload #(
    parameter int NUM_PE    = 64,
    parameter int NUM_SLOTS = 8
);

  import skr_match_pkg::*;
  import skr_match_unit_pkg::*;

  localparam int ERROR_PRINTS = 30;
  localparam int PAIRS = NUM_PE / 2;
  localparam int WORDS = NUM_SLOTS * DESC_BEATS;
  localparam int DONE_CLOCKS_MAX = 3;  // last beat to load done

  // CLOCK AND RESET
  logic   clk;
  logic   rst_n;
  longint now = 0;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // DUT
  logic      flush;
  logic      load_start;
  pass_t     load_pass;
  logic      qbeat_valid;
  beat_t     qbeat_data;
  store_wr_t store_wr;
  logic      load_done;

  skr_match_qload #(
      .NUM_PE   (NUM_PE),
      .NUM_SLOTS(NUM_SLOTS)
  ) u_qload (
      .i_clk        (clk),
      .i_rst_n      (rst_n),
      .i_flush      (flush),
      .i_load_start (load_start),
      .i_load_pass  (load_pass),
      .i_qbeat_valid(qbeat_valid),
      .i_qbeat_data (qbeat_data),
      .o_store_wr   (store_wr),
      .o_load_done  (load_done)
  );

  // CHECKS
  int passed = 0;
  int failed = 0;
  int error_prints = 0;
  bit pass_failed;
  string pass_name;

  function automatic void fail(string message);
    pass_failed = 1'b1;
    if (error_prints < ERROR_PRINTS) begin
      error_prints++;
      $error("tb_skr_match_qload: %s, clock %0d: %s", pass_name, now, message);
    end
  endfunction

  function automatic beat_t query_beat(int pass, int query, int beat);
    logic [63:0] mix;
    mix = 64'(pass * 100003 + query * 8 + beat + 1) * 64'h9E37_79B9_7F4A_7C15;
    return {mix, mix[63:32] ^ 32'(query), 16'(pass), 8'(query), 8'(beat)};
  endfunction

  // STORE MODEL
  logic [STORE_WORD_W-1:0] store[PAIRS][WORDS];
  int writes[PAIRS][WORDS];
  bit loading = 1'b0;  // a load is being driven, so writes are expected
  int beats_sent;
  longint last_beat_clock;
  bit done_expected;

  always @(posedge clk) begin
    int pair;
    int word;
    if (rst_n && store_wr.valid === 1'b1) begin
      pair = int'(store_wr.pair);
      word = int'(store_wr.addr);
      if (!loading) fail("store write outside a load");
      if (pair >= PAIRS || word >= WORDS) begin
        fail($sformatf("store write to pair %0d word %0d", pair, word));
      end else begin
        store[pair][word] = store_wr.data;
        writes[pair][word]++;
      end
      if (load_done === 1'b1) fail("store write with load done");
    end
    if (rst_n && load_done === 1'b1 && !done_expected) fail("load done before the last beat");
    now++;
  end

  // ONE PASS
  task automatic run_pass(int pass, int queries, int valid_pct, int flush_at);
    int rows = (queries + NUM_PE - 1) / NUM_PE;
    int sent = 0;
    bit flushed = 1'b0;
    pass_name   = $sformatf("pass %0d of %0d queries", pass, queries);
    pass_failed = 1'b0;
    for (int p = 0; p < PAIRS; p++) for (int w = 0; w < WORDS; w++) writes[p][w] = 0;

    @(negedge clk);
    load_pass.index = pass_index_t'(pass);
    load_pass.first_query = query_index_t'(pass * NUM_PE * NUM_SLOTS);
    load_pass.queries = PASS_QUERIES_W'(queries);
    load_pass.rows = ROWS_W'(rows);
    load_pass.last = 1'b0;
    load_start = 1'b1;
    loading = 1'b1;
    @(negedge clk);
    load_start = 1'b0;
    done_expected = 1'b0;
    if (load_done !== 1'b0) fail("load done still high after the start");
    repeat (random_range(0, 3)) @(negedge clk);

    // Beats in query and beat order, with gaps
    for (int j = 0; j < queries && !flushed; j++) begin
      for (int b = 0; b < DESC_BEATS && !flushed; b++) begin
        while (!chance(
            valid_pct
        )) begin
          qbeat_valid = 1'b0;
          qbeat_data  = 'x;
          @(negedge clk);
        end
        if (flush_at >= 0 && sent == flush_at) begin
          qbeat_valid = 1'b0;
          flush = 1'b1;
          @(negedge clk);
          flush   = 1'b0;
          loading = 1'b0;
          flushed = 1'b1;
        end else begin
          qbeat_valid = 1'b1;
          qbeat_data  = query_beat(pass, j, b);
          sent++;
          @(negedge clk);
        end
      end
    end
    qbeat_valid = 1'b0;
    qbeat_data  = 'x;

    if (flushed) begin
      repeat (4) @(negedge clk);
      if (load_done !== 1'b0) fail("load done after a flush");
    end else begin
      // The last word leaves in the next clock, and done follows it.
      done_expected = 1'b1;
      for (int c = 0; c <= DONE_CLOCKS_MAX && load_done !== 1'b1; c++) @(negedge clk);
      if (load_done !== 1'b1) fail("load done missing");
      loading = 1'b0;
      repeat (random_range(1, 6)) @(negedge clk);
      if (load_done !== 1'b1) fail("load done fell before the next start");

      // Every query in its PE's half of its pair's word, a zero partner for an
      // unpaired last query, and every word of the pass written once.
      for (int j = 0; j < queries; j++) begin
        int pe = j % NUM_PE;
        int slot = j / NUM_PE;
        for (int b = 0; b < DESC_BEATS; b++) begin
          int word = slot * DESC_BEATS + b;
          logic [STORE_WORD_W-1:0] got = store[pe/2][word];
          if (got[(pe%2)*AXI_DATA_W+:AXI_DATA_W] !== query_beat(pass, j, b)) begin
            fail($sformatf("query %0d beat %0d wrong in pair %0d word %0d", j, b, pe / 2, word));
          end
          if (pe % 2 == 0 && j == queries - 1 && got[AXI_DATA_W+:AXI_DATA_W] !== '0) begin
            fail($sformatf("unpaired query %0d beat %0d has a partner that is not zero", j, b));
          end
        end
      end
      for (int p = 0; p < PAIRS; p++) begin
        for (int w = 0; w < WORDS; w++) begin
          int first_query = (w / DESC_BEATS) * NUM_PE + 2 * p;
          int expect_writes = (first_query < queries) ? 1 : 0;
          if (writes[p][w] != expect_writes) begin
            fail($sformatf(
                 "pair %0d word %0d written %0d times, expected %0d",
                 p,
                 w,
                 writes[p][w],
                 expect_writes
                 ));
          end
        end
      end
    end
    if (pass_failed) failed++;
    else passed++;
  endtask

  initial begin
    int seed;
    int passes_wanted;
    int full;
    int queries;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("passes=%d", passes_wanted)) passes_wanted = 60;
    random_seed(seed);
    full = NUM_PE * NUM_SLOTS;
    rst_n = 1'b0;
    flush = 1'b0;
    load_start = 1'b0;
    load_pass = '0;
    qbeat_valid = 1'b0;
    qbeat_data = '0;
    repeat (3) @(negedge clk);
    if (store_wr.valid !== 1'b0 || load_done !== 1'b0) begin
      $error("tb_skr_match_qload: outputs not reset");
      failed++;
    end
    rst_n = 1'b1;
    @(negedge clk);

    run_pass(0, full, 100, -1);
    run_pass(1, 1, 100, -1);
    run_pass(2, full - 1, 70, -1);
    run_pass(3, (NUM_PE < full) ? NUM_PE + 1 : full, 100, -1);
    run_pass(4, (full > 3) ? 3 : full, 50, 13);
    run_pass(5, 2, 100, -1);
    for (int i = 6; i < 6 + passes_wanted; i++) begin
      queries = chance(30) ? full - random_range(0, 1) : random_range(1, full);
      run_pass(i, queries, chance(50) ? 100 : random_range(20, 90), chance(10) ? random_range(
               0, queries * DESC_BEATS - 1) : -1);
    end
    $display("tb_skr_match_qload: build of %0d PEs and %0d slots", NUM_PE, NUM_SLOTS);
    $display("tb_skr_match_qload: %0d passed, %0d failed", passed, failed);
    if (failed != 0) $error("tb_skr_match_qload: FAILED");
    $finish;
  end

endmodule
