// Results out against the burst rule and the ratio test, with a random AXI subordinate.
module tb_skr_match_out;

  import skr_match_pkg::*;

  localparam int JOB_CLOCKS = 200000;  // watchdog of one job
  localparam int ERROR_PRINTS = 30;
  localparam int PAGE_BYTES = 4096;
  localparam int MAX_BURST = 16;

  typedef enum int {
    END_NORMAL,
    END_WRITE_ERROR,
    END_STOP
  } end_e;

  // One job of the bench and what it expects
  typedef struct {
    string name;
    addr_t base;
    int    ratio;
    int    passes[$];
    int    drain_rate;  // percent of clocks with a result offered
    int    aw_rate;  // percent of clocks with AWREADY
    bit    aw_waits_w;  // AWREADY only once its burst's WVALID has been seen
    bit    w_ahead;  // a burst must end on W before its AW is taken
    int    w_rate;
    int    b_delay;  // most clocks from WLAST to B
    end_e  ending;
    int    error_burst;  // first failing response, END_WRITE_ERROR
    int    stop_burst;  // stop once this burst is part way through W, END_STOP
  } job_plan_t;

  typedef struct {
    int first;
    int beats;
    int passed;
    bit pass_end;
  } burst_t;

  // SIGNALS
  logic                                   clk;
  logic                                   rst_n;
  job_t                                   job;
  logic                                   flush;
  logic                                   drain_valid;
  drain_t                                 drain;
  logic                                   drain_ready;
  logic                                   out_stop;
  logic                                   wr_error;
  logic                                   err_write;
  skr_pkg::burst_beats_t                  cnt_results;
  skr_pkg::burst_beats_t                  cnt_passed;
  logic                                   cnt_pass;
  logic                                   out_idle;
  logic                                   awvalid;
  logic                                   awready;
  logic                  [  AXI_ID_W-1:0] awid;
  addr_t                                  awaddr;
  logic                  [           7:0] awlen;
  logic                  [           2:0] awsize;
  logic                  [           1:0] awburst;
  logic                                   awlock;
  logic                  [           3:0] awcache;
  logic                  [           2:0] awprot;
  logic                  [           3:0] awqos;
  logic                                   wvalid;
  logic                                   wready;
  beat_t                                  wdata;
  logic                  [AXI_STRB_W-1:0] wstrb;
  logic                                   wlast;
  logic                                   bvalid;
  logic                                   bready;
  logic                  [  AXI_ID_W-1:0] bid;
  logic                  [           1:0] bresp;

  skr_match_out u_dut (
      .i_clk        (clk),
      .i_rst_n      (rst_n),
      .i_job        (job),
      .i_flush      (flush),
      .i_drain_valid(drain_valid),
      .i_drain      (drain),
      .o_drain_ready(drain_ready),
      .i_out_stop   (out_stop),
      .o_wr_error   (wr_error),
      .o_err_write  (err_write),
      .o_cnt_results(cnt_results),
      .o_cnt_passed (cnt_passed),
      .o_cnt_pass   (cnt_pass),
      .o_out_idle   (out_idle),
      .o_axi_awvalid(awvalid),
      .i_axi_awready(awready),
      .o_axi_awid   (awid),
      .o_axi_awaddr (awaddr),
      .o_axi_awlen  (awlen),
      .o_axi_awsize (awsize),
      .o_axi_awburst(awburst),
      .o_axi_awlock (awlock),
      .o_axi_awcache(awcache),
      .o_axi_awprot (awprot),
      .o_axi_awqos  (awqos),
      .o_axi_wvalid (wvalid),
      .i_axi_wready (wready),
      .o_axi_wdata  (wdata),
      .o_axi_wstrb  (wstrb),
      .o_axi_wlast  (wlast),
      .i_axi_bvalid (bvalid),
      .o_axi_bready (bready),
      .i_axi_bid    (bid),
      .i_axi_bresp  (bresp)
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
    if (errors <= ERROR_PRINTS) $display("tb_skr_match_out: ERROR at clock %0d: %s", now, text);
  endfunction

  // JOB UNDER TEST
  job_plan_t plan;
  nn_t       results    [$];
  bit        result_last[$];
  bit        result_pass[$];
  int        taken_at   [$];  // clock each result was taken by the unit
  burst_t    bursts     [$];
  int        written    [$];  // W beats seen per result

  // Reference of the ratio test, in 64 bits
  function automatic bit ratio_pass(nn_t nn, int ratio);
    longint unsigned lhs;
    longint unsigned rhs;
    lhs = longint'(nn.best_dist) << 16;
    rhs = longint'(ratio) * longint'(nn.second_dist);
    return lhs < rhs;
  endfunction

  // A burst starts at the first result not yet written and runs to 16 beats, to
  // the end of its 4 KB page or to the last result of its pass, whichever is first.
  function automatic void plan_bursts();
    int first;
    bursts.delete();
    first = 0;
    foreach (plan.passes[p]) begin
      int pass_end;
      int query;
      pass_end = first + plan.passes[p];
      query = first;
      while (query < pass_end) begin
        burst_t burst;
        longint unsigned addr;
        int to_page;
        addr = longint'(plan.base) + 16 * longint'(query);
        to_page = (PAGE_BYTES - int'(addr % PAGE_BYTES)) / 16;
        burst.first = query;
        burst.beats = MAX_BURST;
        if (to_page < burst.beats) burst.beats = to_page;
        if (pass_end - query < burst.beats) burst.beats = pass_end - query;
        burst.passed = 0;
        for (int j = query; j < query + burst.beats; j++) burst.passed += result_pass[j];
        burst.pass_end = (query + burst.beats == pass_end);
        bursts.push_back(burst);
        query += burst.beats;
      end
      first = pass_end;
    end
  endfunction

  // Distances with a share of ties, of zeros and of d1 at the edge of the test,
  // where d1 x 65,536 is just below, equal to or just above R x d2
  function automatic nn_t random_nn(int ratio);
    nn_t nn;
    longint unsigned d1;
    longint unsigned d2;
    nn.best_index = entry_index_t'($urandom);
    nn.second_index = entry_index_t'($urandom);
    d1 = $urandom_range(23'h7F_0000);
    d2 = d1 + $urandom_range(23'h7F_FFFF - int'(d1));
    case ($urandom_range(
        7
    ))
      0: d2 = d1;
      1: begin
        d1 = 0;
        d2 = $urandom_range(1);
      end
      2: d1 = (longint'(ratio) * d2 >> 16) + $urandom_range(1);
      3: begin
        d2 = 65536 * longint'($urandom_range(1, 127));
        d1 = (longint'(ratio) * d2 >> 16) + $urandom_range(1);
      end
      default: ;
    endcase
    if (d1 > d2) d1 = d2;
    nn.best_dist   = dist_t'(d1);
    nn.second_dist = dist_t'(d2);
    return nn;
  endfunction

  function automatic void plan_results();
    int total;
    results.delete();
    result_last.delete();
    result_pass.delete();
    taken_at.delete();
    written.delete();
    foreach (plan.passes[p]) begin
      for (int j = 0; j < plan.passes[p]; j++) begin
        nn_t nn;
        nn = random_nn(plan.ratio);
        results.push_back(nn);
        result_last.push_back(j == plan.passes[p] - 1);
        result_pass.push_back(ratio_pass(nn, plan.ratio));
        taken_at.push_back(-1);
        written.push_back(0);
      end
    end
    total = results.size();
    if (total == 0) fail("job without results");
  endfunction

  // DRAIN SOURCE
  int drain_next;
  bit drain_on;

  always @(posedge clk) begin
    int next;
    next = drain_next;
    if (!rst_n || flush) begin
      drain_valid <= 1'b0;
      drain_next  <= 0;
    end else begin
      if (drain_valid && drain_ready) begin
        taken_at[next] = now;
        next++;
      end
      drain_next <= next;
      if (drain_valid && !drain_ready) begin
        drain_valid <= 1'b1;
      end else if (drain_on && next < results.size() && $urandom_range(99) < plan.drain_rate) begin
        drain_valid <= 1'b1;
        drain.nn    <= results[next];
        drain.last  <= result_last[next];
      end else begin
        drain_valid <= 1'b0;
      end
    end
  end

  // AXI SUBORDINATE
  typedef struct {
    int burst;
    int beats;
  } w_burst_t;

  typedef struct {
    int burst;
    int due;
    bit bad;
  } b_resp_t;

  int       aw_started;  // AWVALID rises, that is bursts started
  int       aw_accepted;
  int       aw_after_stop;
  w_burst_t w_open                                                          [$];
  int       w_beat;
  int       w_beats_done;
  int       w_bursts_done;  // bursts whose WLAST was taken
  int       w_ahead_bursts;  // of these, taken before their AW
  int       b_owed;  // bursts with a response queued or sent
  b_resp_t  b_queue                                                         [$];
  int       b_sent;
  int       b_errors_sent;
  int       first_error;  // burst of the first failing response, or -1
  bit       aw_prev_wait;  // AWVALID held without AWREADY in the last clock
  bit       stop_seen;  // the unit has seen the stop for a whole clock

  always @(posedge clk) stop_seen <= rst_n && !flush && out_stop;

  bit aw_draw;
  bit aw_waits_w;

  always @(posedge clk) begin
    if (!rst_n) begin
      aw_draw <= 1'b0;
      wready  <= 1'b0;
      bvalid  <= 1'b0;
      bid     <= '0;
      bresp   <= '0;
    end else begin
      aw_draw <= ($urandom_range(99) < plan.aw_rate);
      wready  <= ($urandom_range(99) < plan.w_rate);
    end
  end

  // A subordinate may hold AWREADY low until the WVALID of the same burst, which it
  // sees in this clock or has seen before.
  assign awready = aw_draw && (!aw_waits_w || (w_bursts_done > aw_accepted) ||
                               ((w_bursts_done == aw_accepted) && (wvalid || w_beat != 0)));

  logic [AXI_ID_W+AXI_ADDR_W+7:0] aw_word_r;
  logic [AXI_DATA_W+AXI_STRB_W:0] w_word_r;
  bit aw_wait_r;
  bit w_wait_r;

  always @(posedge clk) begin
    if (rst_n && !flush) begin
      if (aw_wait_r && !(awvalid && {awid, awaddr, awlen} == aw_word_r))
        fail("AW changed before it was accepted");
      if (w_wait_r && !(wvalid && {wlast, wstrb, wdata} == w_word_r))
        fail("W changed before it was accepted");
    end
    aw_wait_r <= rst_n && awvalid && !awready;
    w_wait_r  <= rst_n && wvalid && !wready;
    aw_word_r <= {awid, awaddr, awlen};
    w_word_r  <= {wlast, wstrb, wdata};
  end

  function automatic result_t expected_record(int query);
    result_t record;
    record = '0;
    record.query = 16'(query);
    record.best_index = 24'(results[query].best_index);
    record.second_index = 24'(results[query].second_index);
    record.best_dist = 24'(results[query].best_dist);
    record.second_dist = 24'(results[query].second_dist);
    record.flags = 8'(result_pass[query]);
    return record;
  endfunction

  // Address and data channels, in one block so that a W beat may follow its AW in
  // the same clock
  always @(posedge clk) begin
    if (!rst_n || flush) begin
      aw_started     <= 0;
      aw_accepted    <= 0;
      aw_prev_wait   <= 1'b0;
      w_open.delete();
      w_beat         <= 0;
      w_beats_done   <= 0;
      w_bursts_done  <= 0;
      w_ahead_bursts <= 0;
      b_owed         <= 0;
      b_queue.delete();
    end else begin
      int accepted;
      int w_ended;
      accepted = aw_accepted;
      w_ended  = w_bursts_done;

      // A burst's W beats may flow from the clock its AWVALID rises
      if (awvalid && !aw_prev_wait) begin
        burst_t expect_burst;
        w_burst_t open;
        open.burst = aw_started;
        open.beats = int'(awlen) + 1;
        w_open.push_back(open);
        aw_started <= aw_started + 1;
        if (stop_seen) aw_after_stop++;
        if (aw_started >= bursts.size()) begin
          fail($sformatf("burst %0d started, the job has %0d", aw_started, bursts.size()));
        end else begin
          expect_burst = bursts[aw_started];
          if (awaddr != plan.base + addr_t'(16 * expect_burst.first) ||
              int'(awlen) != expect_burst.beats - 1)
            fail($sformatf(
                 "burst %0d at 0x%0h length %0d, expected 0x%0h length %0d",
                 aw_started,
                 awaddr,
                 int'(awlen) + 1,
                 plan.base + addr_t'(16 * expect_burst.first),
                 expect_burst.beats
                 ));
          for (int j = expect_burst.first; j < expect_burst.first + expect_burst.beats; j++) begin
            if (taken_at[j] < 0 || taken_at[j] >= now)
              fail($sformatf("burst %0d started before result %0d was drained", aw_started, j));
          end
        end
        if (awid != '0 || awsize != 3'd4 || awburst != 2'b01 || awlock != 1'b0 ||
            awcache != 4'b0011 || awprot != '0 || awqos != '0)
          fail("AW attributes differ from ID 0, 16-byte INCR, cache 0011, no lock, prot or qos");
      end
      aw_prev_wait <= awvalid && !awready;
      if (awvalid && awready) accepted++;
      aw_accepted <= accepted;

      if (wvalid && w_open.size() == 0) fail("WVALID before the AWVALID of its burst");
      if (wvalid && wready) begin
        if (w_open.size() != 0) begin
          int burst;
          int query;
          burst = w_open[0].burst;
          if (burst < bursts.size()) begin
            query = bursts[burst].first + w_beat;
            if (wdata != beat_t'(expected_record(query)))
              fail($sformatf(
                   "result %0d written as %032h, expected %032h",
                   query,
                   wdata,
                   expected_record(
                       query
                   )
                   ));
            written[query]++;
          end
          if (wstrb != '1) fail("WSTRB not all ones");
          if (wlast != (w_beat == w_open[0].beats - 1))
            fail($sformatf("WLAST %0d on beat %0d of %0d", wlast, w_beat, w_open[0].beats));
          w_beats_done <= w_beats_done + 1;
          if (w_beat == w_open[0].beats - 1) begin
            void'(w_open.pop_front());
            if (w_ended >= accepted) w_ahead_bursts <= w_ahead_bursts + 1;
            w_ended++;
            w_beat <= 0;
          end else begin
            w_beat <= w_beat + 1;
          end
        end
      end
      w_bursts_done <= w_ended;

      // A response is owed once both the AW and the last W beat of its burst are taken
      if (b_owed < accepted && b_owed < w_ended) begin
        b_resp_t resp;
        resp.burst = b_owed;
        resp.due   = now + $urandom_range(plan.b_delay);
        resp.bad   = 1'b0;
        b_queue.push_back(resp);
        b_owed <= b_owed + 1;
      end
    end
  end

  // Response channel
  always @(posedge clk) begin
    if (!rst_n || flush) begin
      bvalid        <= 1'b0;
      b_sent        <= 0;
      b_errors_sent <= 0;
      first_error   <= -1;
    end else begin
      if (bvalid && !bready) fail("BREADY low out of reset");
      bvalid <= 1'b0;
      if (b_queue.size() != 0 && b_queue[0].due <= now && $urandom_range(3) != 0) begin
        int burst;
        bit bad;
        int kind;
        burst = b_queue[0].burst;
        void'(b_queue.pop_front());
        bad = (plan.ending == END_WRITE_ERROR) &&
            ((burst == plan.error_burst) || (burst > plan.error_burst && $urandom_range(1) == 0));
        kind = $urandom_range(2);
        bvalid <= 1'b1;
        bid <= (bad && kind == 2) ? AXI_ID_W'(1 + $urandom_range(14)) : '0;
        bresp <= !bad ? (($urandom_range(
            1
        ) == 0) ? 2'b00 : 2'b01) : (kind == 0) ? 2'b10 : (kind == 1) ? 2'b11 : 2'b00;
        b_sent <= b_sent + 1;
        if (bad) begin
          b_errors_sent <= b_errors_sent + 1;
          if (first_error < 0) first_error <= burst;
        end
      end
    end
  end

  // COUNTERS
  int sum_results;
  int sum_passed;
  int sum_passes;
  int err_pulses;

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      sum_results <= 0;
      sum_passed  <= 0;
      sum_passes  <= 0;
      err_pulses  <= 0;
    end else begin
      sum_results <= sum_results + int'(cnt_results);
      sum_passed  <= sum_passed + int'(cnt_passed);
      sum_passes  <= sum_passes + int'(cnt_pass);
      err_pulses  <= err_pulses + int'(err_write);
      if (cnt_pass && cnt_results == '0) fail("pass counted without results");
    end
  end

  // Idle must never hide a started burst.
  always @(posedge clk) begin
    if (rst_n && !flush && out_idle && (aw_started != b_sent || awvalid || wvalid))
      fail($sformatf("idle with %0d bursts started and %0d responses", aw_started, b_sent));
  end

  // Nothing is offered on the bus once a reset edge has passed and while reset is held.
  bit reset_edge;

  always @(posedge clk) begin
    if (!rst_n && reset_edge && (awvalid || wvalid || bready))
      fail("AWVALID, WVALID or BREADY high in reset");
    reset_edge <= !rst_n;
  end

  // RUN ONE JOB
  task automatic wait_clocks(int clocks);
    repeat (clocks) @(posedge clk);
  endtask

  task automatic run_job(ref int passed, ref int failed);
    int errors_before;
    int start;
    int total;
    int expect_results;
    int expect_passed;
    int expect_passes;
    int expect_bursts;
    errors_before = errors;
    total = 0;
    foreach (plan.passes[p]) total += plan.passes[p];

    // Flush, then load the settings, as at the start of a job
    @(negedge clk);
    flush = 1'b1;
    drain_on = 1'b0;
    out_stop = 1'b0;
    aw_after_stop = 0;
    aw_waits_w = plan.aw_waits_w;
    @(negedge clk);
    flush = 1'b0;
    job = '0;
    job.result_base = plan.base;
    job.ratio = 16'(plan.ratio);
    plan_results();
    plan_bursts();
    if (plan.error_burst >= bursts.size()) plan.error_burst = bursts.size() - 1;
    @(negedge clk);
    drain_on = 1'b1;
    start = now;

    case (plan.ending)
      END_NORMAL: begin
        while (sum_passes < plan.passes.size() && now - start < JOB_CLOCKS) @(posedge clk);
        wait_clocks(4);
      end
      END_WRITE_ERROR: begin
        while (!wr_error && now - start < JOB_CLOCKS) @(posedge clk);
        @(negedge clk);
        out_stop = 1'b1;
      end
      END_STOP: begin
        // Stop while the chosen burst is part way through W, and with an AW
        // waiting when AWREADY waits for W
        while (!(wvalid && wready && !wlast && w_open.size() != 0 &&
                 w_open[0].burst >= plan.stop_burst &&
                 (!plan.aw_waits_w || (awvalid && !awready))) &&
               sum_passes < plan.passes.size() && now - start < JOB_CLOCKS)
        @(posedge clk);
        @(negedge clk);
        out_stop = 1'b1;
      end
      default: ;
    endcase

    // Wait for the unit to settle with every started burst answered
    while (!(out_idle && b_queue.size() == 0 && !bvalid) && now - start < JOB_CLOCKS)
      @(posedge clk);
    wait_clocks(3);
    if (now - start >= JOB_CLOCKS) fail("job did not finish in time");
    if (!out_idle) fail("unit not idle at the end of the job");

    // Expected counts from the bursts that were answered, up to the first failure
    expect_bursts  = (plan.ending == END_NORMAL) ? bursts.size() : aw_started;
    expect_results = 0;
    expect_passed  = 0;
    expect_passes  = 0;
    for (int b = 0; b < expect_bursts && b < bursts.size(); b++) begin
      if (first_error >= 0 && b >= first_error) break;
      expect_results += bursts[b].beats;
      expect_passed += bursts[b].passed;
      expect_passes += bursts[b].pass_end;
    end

    if (aw_started != expect_bursts)
      fail($sformatf("%0d bursts started, expected %0d", aw_started, expect_bursts));
    if (aw_accepted != aw_started) fail("a started burst was never accepted");
    if (b_sent != aw_started) fail($sformatf("%0d responses for %0d bursts", b_sent, aw_started));
    if (w_open.size() != 0) fail("a started burst did not complete its W beats");
    if (aw_after_stop != 0) fail($sformatf("%0d bursts started after the stop", aw_after_stop));
    if (plan.w_ahead && w_ahead_bursts == 0) fail("no burst ended on W before its AW was taken");
    if (sum_results != expect_results || sum_passed != expect_passed || sum_passes != expect_passes)
      fail($sformatf(
           "counted %0d results, %0d passed, %0d passes, expected %0d, %0d, %0d",
           sum_results,
           sum_passed,
           sum_passes,
           expect_results,
           expect_passed,
           expect_passes
           ));
    if (err_pulses != b_errors_sent)
      fail($sformatf("%0d error pulses for %0d failing responses", err_pulses, b_errors_sent));
    if (wr_error != (b_errors_sent != 0)) fail("write error flag does not match the responses");
    if (plan.ending == END_WRITE_ERROR && first_error != plan.error_burst)
      fail($sformatf(
           "first failing response on burst %0d, planned %0d", first_error, plan.error_burst));
    for (int j = 0; j < total; j++) begin
      int expect_writes;
      expect_writes = 0;
      for (int b = 0; b < aw_started && b < bursts.size(); b++)
      if (j >= bursts[b].first && j < bursts[b].first + bursts[b].beats) expect_writes = 1;
      if (written[j] != expect_writes)
        fail($sformatf("result %0d written %0d times, expected %0d", j, written[j], expect_writes));
    end

    if (errors == errors_before) passed++;
    else failed++;
    $display(
        "tb_skr_match_out: job %s, %0d results in %0d passes, %0d bursts started, %0d counted, %0d clocks: %s",
        plan.name, total, plan.passes.size(), aw_started, sum_results, now - start,
        (errors == errors_before) ? "pass" : "FAIL");
  endtask

  function automatic void base_plan(string name);
    plan.name  = name;
    plan.base  = 40'h12_3456_7F80;
    plan.ratio = 41943;
    plan.passes.delete();
    plan.drain_rate = 100;
    plan.aw_rate = 100;
    plan.aw_waits_w = 1'b0;
    plan.w_ahead = 1'b0;
    plan.w_rate = 100;
    plan.b_delay = 4;
    plan.ending = END_NORMAL;
    plan.error_burst = -1;
    plan.stop_burst = -1;
  endfunction

  function automatic void random_plan(int index);
    int passes;
    base_plan($sformatf("random_%0d", index));
    plan.base = addr_t'({8'($urandom_range(254)), 32'($urandom)}) & 40'hFF_FFFF_FFF0;
    if ($urandom_range(3) == 0) plan.base[11:4] = 8'(256 - $urandom_range(1, 20));
    case ($urandom_range(
        3
    ))
      0: plan.ratio = 0;
      1: plan.ratio = 32768;
      2: plan.ratio = 65535;
      default: plan.ratio = $urandom_range(65535);
    endcase
    passes = $urandom_range(1, 4);
    for (int p = 0; p < passes; p++)
    plan.passes.push_back((p < passes - 1) ? $urandom_range(1, 3) * 64 : $urandom_range(1, 200));
    plan.drain_rate = $urandom_range(30, 100);
    plan.aw_rate = $urandom_range(10, 100);
    plan.aw_waits_w = ($urandom_range(3) == 0);
    plan.w_rate = $urandom_range(10, 100);
    plan.b_delay = $urandom_range(0, 60);
    case ($urandom_range(
        3
    ))
      0: begin
        plan.ending = END_WRITE_ERROR;
        plan.error_burst = $urandom_range(0, 4);
      end
      1: begin
        plan.ending = END_STOP;
        plan.stop_burst = $urandom_range(0, 4);
      end
      default: ;
    endcase
  endfunction

  // TESTS
  int passed_jobs = 0;
  int failed_jobs = 0;
  int random_jobs;
  int seed;

  initial begin
    if (!$value$plusargs("JOBS=%d", random_jobs)) random_jobs = 40;
    if ($value$plusargs("SEED=%d", seed)) void'($urandom(seed));
    rst_n = 1'b0;
    flush = 1'b0;
    drain_on = 1'b0;
    out_stop = 1'b0;
    job = '0;
    base_plan("reset");
    wait_clocks(5);
    @(negedge clk);
    rst_n = 1'b1;
    wait_clocks(2);

    // Eight beats before a page end, passes of 40, 40 and 21 results
    base_plan("page_and_pass_ends");
    plan.passes = '{40, 40, 21};
    run_job(passed_jobs, failed_jobs);

    // The same rule under slow AW, W and responses and a sparse drain
    base_plan("backpressure");
    plan.base = 40'h00_0000_0FF0;
    plan.passes = '{17, 1, 300};
    plan.drain_rate = 60;
    plan.aw_rate = 15;
    plan.w_rate = 25;
    plan.b_delay = 40;
    run_job(passed_jobs, failed_jobs);

    // SLVERR on the fourth burst of seven, later responses failing at random
    base_plan("write_error");
    plan.base = 40'h00_8000_0F40;
    plan.passes = '{64, 36};
    plan.aw_rate = 50;
    plan.w_rate = 70;
    plan.b_delay = 20;
    plan.ending = END_WRITE_ERROR;
    plan.error_burst = 3;
    run_job(passed_jobs, failed_jobs);

    // Stop while the third burst is part way through W
    base_plan("stop_mid_burst");
    plan.base = 40'h00_0000_1000;
    plan.passes = '{128, 128};
    plan.w_rate = 40;
    plan.b_delay = 30;
    plan.ending = END_STOP;
    plan.stop_burst = 2;
    run_job(passed_jobs, failed_jobs);

    // The next job numbers its results from 0 again
    base_plan("after_stop");
    plan.passes = '{20};
    run_job(passed_jobs, failed_jobs);

    // AWREADY only with the WVALID of its burst, and every other channel ready
    base_plan("aw_waits_for_w");
    plan.passes = '{100};
    plan.aw_waits_w = 1'b1;
    run_job(passed_jobs, failed_jobs);

    // The same with AWREADY late and rare, so that whole bursts pass on W first
    // and several started bursts wait for their responses
    base_plan("aw_waits_for_w_slow");
    plan.base = 40'h00_0000_0FC0;
    plan.passes = '{64, 3, 1, 90};
    plan.aw_waits_w = 1'b1;
    plan.w_ahead = 1'b1;
    plan.aw_rate = 3;
    plan.w_rate = 80;
    plan.b_delay = 50;
    run_job(passed_jobs, failed_jobs);

    // Stop with an AW waiting for AWREADY and its W beats under way
    base_plan("aw_waits_for_w_stop");
    plan.passes = '{128, 40};
    plan.aw_waits_w = 1'b1;
    plan.aw_rate = 20;
    plan.w_rate = 50;
    plan.b_delay = 20;
    plan.ending = END_STOP;
    plan.stop_burst = 2;
    run_job(passed_jobs, failed_jobs);

    // Addresses that carry into bit 24, past a 16 MB boundary
    base_plan("carry_past_16mb");
    plan.base = 40'h12_34FF_FF00;
    plan.passes = '{48};
    run_job(passed_jobs, failed_jobs);

    for (int index = 0; index < random_jobs; index++) begin
      random_plan(index);
      run_job(passed_jobs, failed_jobs);
    end

    $display("tb_skr_match_out: %0d passed, %0d failed", passed_jobs, failed_jobs);
    if (failed_jobs != 0 || errors != 0) $error("tb_skr_match_out: %0d errors", errors);
    $finish;
  end

endmodule
