// Matcher read engine against a memory model, with the burst, order, credit, error and stop rules.
module tb_skr_match_rd;

  import skr_match_pkg::*;
  import skr_match_unit_pkg::*;

  localparam int ERROR_PRINTS = 30;
  localparam int JOB_CLOCKS_MAX = 400000;
  localparam int WARM_BEATS = 1024;  // map beats before the stream rate is measured
  localparam real RATE_AIM = 0.9;  // map beats per clock at a mean read latency of 64
  localparam int FULL_RATE_ENTRIES = 512;
  localparam longint ADDR_END = 64'h100_0000_0000;  // 2^40
  localparam longint QUERY_REGION = 64'h10_0000_0000;
  localparam longint MAP_REGION = 64'h80_0000_0000;

  // CLOCK AND RESET
  logic   clk;
  logic   rst_n;
  longint now = 0;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // DUT
  job_t                                 job;
  logic                                 flush;
  logic                                 load_start;
  pass_t                                load_pass;
  logic                                 sweep_start;
  pass_index_t                          sweep_pass;
  logic                                 sweep_issued;
  logic                                 qbeat_valid;
  beat_t                                qbeat_data;
  logic                                 mbeat_valid;
  beat_t                                mbeat_data;
  logic                                 map_pop;
  logic                                 rd_stop;
  logic                                 rd_error;
  pass_index_t                          rd_error_pass;
  logic                                 err_read;
  logic                                 rd_idle;
  logic                                 arvalid;
  logic                                 arready;
  logic        [          AXI_ID_W-1:0] arid;
  addr_t                                araddr;
  logic        [skr_pkg::AXI_LEN_W-1:0] arlen;
  logic        [                   2:0] arsize;
  logic        [                   1:0] arburst;
  logic                                 arlock;
  logic        [                   3:0] arcache;
  logic        [                   2:0] arprot;
  logic        [                   3:0] arqos;
  logic                                 rvalid;
  logic                                 rready;
  logic        [          AXI_ID_W-1:0] rid;
  beat_t                                rdata;
  logic        [                   1:0] rresp;
  logic                                 rlast;

  skr_match_rd u_rd (
      .i_clk          (clk),
      .i_rst_n        (rst_n),
      .i_job          (job),
      .i_flush        (flush),
      .i_load_start   (load_start),
      .i_load_pass    (load_pass),
      .i_sweep_start  (sweep_start),
      .i_sweep_pass   (sweep_pass),
      .o_sweep_issued (sweep_issued),
      .o_qbeat_valid  (qbeat_valid),
      .o_qbeat_data   (qbeat_data),
      .o_mbeat_valid  (mbeat_valid),
      .o_mbeat_data   (mbeat_data),
      .i_map_pop      (map_pop),
      .i_rd_stop      (rd_stop),
      .o_rd_error     (rd_error),
      .o_rd_error_pass(rd_error_pass),
      .o_err_read     (err_read),
      .o_rd_idle      (rd_idle),
      .o_axi_arvalid  (arvalid),
      .i_axi_arready  (arready),
      .o_axi_arid     (arid),
      .o_axi_araddr   (araddr),
      .o_axi_arlen    (arlen),
      .o_axi_arsize   (arsize),
      .o_axi_arburst  (arburst),
      .o_axi_arlock   (arlock),
      .o_axi_arcache  (arcache),
      .o_axi_arprot   (arprot),
      .o_axi_arqos    (arqos),
      .i_axi_rvalid   (rvalid),
      .o_axi_rready   (rready),
      .i_axi_rid      (rid),
      .i_axi_rdata    (rdata),
      .i_axi_rresp    (rresp),
      .i_axi_rlast    (rlast)
  );

  // JOB PLANS
  typedef struct {
    string  name;
    longint q_base;
    int     q_stride;
    int     q_count;
    longint m_base;
    int     m_count;
    int     pass_size;      // queries of every pass but the last
    int     first_pass;     // earlier passes of the job are not run
    int     ready_pct;      // ARREADY
    int     gap_pct;        // clocks without a due R beat
    int     lat_min;        // clocks from AR acceptance to the first beat
    int     lat_max;
    int     pop_pct;        // map FIFO pops while it holds beats of a loaded pass
    int     stop_clock;     // clocks after the start, 0 for none
    int     err_burst;      // n-th burst of the job fails, 0 for none
    bit     err_bad_id;     // by its ID rather than its response
    bit     err_twice;      // and the last beat of the next burst fails as well
    bit     err_sweep_end;  // the last burst of sweep 0 fails instead, once sweep 1 is issuing
    bit     err_ar_sync;    // an AR waits for ARREADY until the clock of the failing beat
    bit     measure;        // map beats per clock after the first WARM_BEATS
    real    rate_aim;
  } plan_t;

  typedef struct {
    longint addr;
    int     pass;
  } req_t;

  typedef struct {
    longint addr;
    int     beats;
    bit     to_map;
    int     pass;
    longint due;
    int     err_beat;  // -1 for none
    bit     bad_id;
  } burst_t;

  plan_t plan;

  // CHECKS
  int passed = 0;
  int failed = 0;
  int error_prints = 0;
  bit job_failed;

  function automatic void fail(string message);
    job_failed = 1'b1;
    if (error_prints < ERROR_PRINTS) begin
      error_prints++;
      $error("tb_skr_match_rd: %s, clock %0d: %s", plan.name, now, message);
    end
  endfunction

  function automatic beat_t beat_data(longint addr);
    logic [63:0] mix;
    mix = 64'(addr) * 64'h9E37_79B9_7F4A_7C15;
    return {mix, mix[31:8], addr[39:0]};
  endfunction

  // JOB STATE
  bit job_run = 1'b0;  // set by the test list, cleared when the job has ended
  int num_passes;
  int load_next;
  int sweep_next;
  bit load_active;
  bit sweep_active;
  int load_wait;
  int sweep_wait;
  int load_left;
  bit pass_loaded[$];
  int pass_popped[$];
  int fifo[$];  // pass of every map beat in the map FIFO
  req_t q_reqs[$];  // beats still to be requested
  req_t m_reqs[$];
  longint q_outs[$];  // beats still to be delivered
  longint m_outs[$];
  burst_t rd_queue[$];
  int rd_beat;
  bit ar_held;
  addr_t ar_held_addr;
  logic [skr_pkg::AXI_LEN_W-1:0] ar_held_len;
  burst_t ar_burst;
  longint issued;
  longint completed;
  longint map_requested;
  longint pops_done;
  int bursts_seen;
  bit sweep_expect;
  bit stopping;
  longint stop_at;
  bit err_seen;
  longint err_at;
  int err_pass;
  int err_beats;
  int err_pass_last = -1;  // pass of the first error of the last job
  bit flush_now;
  longint job_start;
  int delivered_q;
  int delivered_m;
  longint warm_clock;
  longint last_map_clock;
  real job_rate;

  // Beat on R in the current clock, and in the clock before
  bit cur_valid;
  burst_t cur_burst;
  longint cur_addr;
  bit cur_err;
  bit cur_last;
  bit prev_valid;
  bit prev_map;
  longint prev_addr;
  bit prev_drop;
  bit prev_err;
  bit rst_seen;

  // Scenarios reached over the run
  int seen_q_split;
  int seen_m_split;
  int seen_q_credit_bypass;
  int seen_credit_wait;
  int seen_err_resp;
  int seen_err_id;
  int seen_err_twice;
  int seen_stop_busy;
  int seen_exokay;
  int seen_ar_wait;
  int seen_reset_busy;

  function automatic void clear_job();
    load_active  = 1'b0;
    sweep_active = 1'b0;
    pass_loaded.delete();
    pass_popped.delete();
    fifo.delete();
    q_reqs.delete();
    m_reqs.delete();
    q_outs.delete();
    m_outs.delete();
    sweep_expect = 1'b0;
    stopping = 1'b0;
    err_seen = 1'b0;
    err_beats = 0;
    delivered_q = 0;
    delivered_m = 0;
    issued = 0;
    completed = 0;
    map_requested = 0;
    pops_done = 0;
    bursts_seen = 0;
    prev_valid = 1'b0;
    prev_err = 1'b0;
  endfunction

  function automatic void clear_memory();
    rd_queue.delete();
    rd_beat   = 0;
    ar_held   = 1'b0;
    cur_valid = 1'b0;
    cur_err   = 1'b0;
  endfunction

  function automatic int pass_queries(int pass);
    int first = pass * plan.pass_size;
    return (plan.q_count - first < plan.pass_size) ? plan.q_count - first : plan.pass_size;
  endfunction

  task automatic begin_load(int pass);
    int first = pass * plan.pass_size;
    int count = pass_queries(pass);
    for (int j = first; j < first + count; j++) begin
      for (int b = 0; b < DESC_BEATS; b++) begin
        longint addr = plan.q_base + longint'(j) * plan.q_stride + 16 * b;
        q_reqs.push_back('{addr: addr, pass: pass});
        q_outs.push_back(addr);
      end
    end
    load_pass.index <= pass_index_t'(pass);
    load_pass.first_query <= query_index_t'(first);
    load_pass.queries <= PASS_QUERIES_W'(count);
    load_pass.rows <= ROWS_W'((count + MAX_PE - 1) / MAX_PE);
    load_pass.last <= (pass == num_passes - 1);
    load_start <= 1'b1;
    load_left   = DESC_BEATS * count;
    load_active = 1'b1;
  endtask

  task automatic begin_sweep(int pass);
    for (int m = 0; m < DESC_BEATS * plan.m_count; m++) begin
      longint addr = plan.m_base + 16 * m;
      m_reqs.push_back('{addr: addr, pass: pass});
      m_outs.push_back(addr);
    end
    sweep_pass  <= pass_index_t'(pass);
    sweep_start <= 1'b1;
    sweep_active = 1'b1;
  endtask

  // OUTPUTS OF THE ENGINE
  // Every R beat that is kept leaves the engine in the next clock.
  task automatic check_outputs();
    bit want_q = prev_valid && !prev_drop && !prev_map;
    bit want_m = prev_valid && !prev_drop && prev_map;
    if (qbeat_valid !== want_q)
      fail($sformatf("query beat valid %b, expected %b", qbeat_valid, want_q));
    if (mbeat_valid !== want_m)
      fail($sformatf("map beat valid %b, expected %b", mbeat_valid, want_m));
    if (qbeat_valid === 1'b1) begin
      if (q_outs.size() == 0) begin
        fail("query beat beyond the loads");
      end else begin
        longint addr = q_outs.pop_front();
        if (qbeat_data !== beat_data(addr)) fail($sformatf("query beat of %h out of order", addr));
        if (want_q && addr != prev_addr)
          fail($sformatf("query beat %h, R carried %h", addr, prev_addr));
      end
      delivered_q++;
      load_left--;
      if (load_left == 0 && load_active) begin
        load_active = 1'b0;
        pass_loaded[load_next-1] = 1'b1;
      end
    end
    if (mbeat_valid === 1'b1) begin
      if (m_outs.size() == 0) begin
        fail("map beat beyond the sweeps");
      end else begin
        longint addr = m_outs.pop_front();
        if (mbeat_data !== beat_data(addr)) fail($sformatf("map beat of %h out of order", addr));
        if (want_m && addr != prev_addr)
          fail($sformatf("map beat %h, R carried %h", addr, prev_addr));
      end
      fifo.push_back(plan.first_pass + delivered_m / (DESC_BEATS * plan.m_count));
      delivered_m++;
      if (fifo.size() > MAP_FIFO_BEATS) fail("map FIFO overflow");
      if (plan.measure) begin
        if (delivered_m == WARM_BEATS) warm_clock = now;
        last_map_clock = now;
      end
    end
    if (err_read !== prev_err) fail($sformatf("error pulse %b, expected %b", err_read, prev_err));
    if (rd_error !== err_seen) fail($sformatf("read error %b, expected %b", rd_error, err_seen));
    if (err_seen && rd_error_pass !== pass_index_t'(err_pass)) begin
      fail($sformatf("read error in pass %0d, expected %0d", rd_error_pass, err_pass));
    end
  endtask

  // Every burst is as long as the rules allow: 16 beats, the end of a run of
  // consecutive beats of one pass, or the 4 KB boundary.
  function automatic int longest_burst(bit to_map, longint addr);
    int run = 0;
    int to_page = int'((4096 - addr % 4096) / 16);
    if (to_map) begin
      while (run < AXI_MAX_BEATS && run < m_reqs.size() && m_reqs[run].addr == addr + 16 * run &&
             m_reqs[run].pass == m_reqs[0].pass)
      run++;
    end else begin
      while (run < AXI_MAX_BEATS && run < q_reqs.size() && q_reqs[run].addr == addr + 16 * run &&
             q_reqs[run].pass == q_reqs[0].pass)
      run++;
    end
    return (to_page < run) ? to_page : run;
  endfunction

  // READ ADDRESS CHANNEL
  task automatic check_ar();
    if (arvalid !== 1'b1) begin
      if (ar_held) fail("ARVALID fell before the address was accepted");
      ar_held = 1'b0;
      return;
    end
    if (ar_held) begin
      if (araddr !== ar_held_addr || arlen !== ar_held_len)
        fail("AR changed before it was accepted");
    end else begin
      burst_t burst;
      longint addr = longint'(araddr);
      int beats = int'(arlen) + 1;
      bit to_map;
      if (stopping && now > stop_at) fail("AR issued after the stop");
      if (err_seen && now > err_at) fail("AR issued after a read error");
      if (arid !== '0 || arsize !== 3'd4 || arburst !== 2'b01 || arlock !== 1'b0 ||
          arcache !== 4'b0011 || arprot !== '0 || arqos !== '0) begin
        fail("AR attributes");
      end
      if (addr % 16 != 0) fail($sformatf("AR at %h not on a beat", addr));
      if (beats > AXI_MAX_BEATS) fail($sformatf("AR of %0d beats", beats));
      if (addr / 4096 != (addr + 16 * beats - 1) / 4096)
        fail($sformatf("AR at %h crosses 4 KB", addr));
      if (q_reqs.size() != 0 && q_reqs[0].addr == addr) begin
        to_map = 1'b0;
      end else if (m_reqs.size() != 0 && m_reqs[0].addr == addr) begin
        to_map = 1'b1;
      end else begin
        fail($sformatf("AR at %h, neither the next query nor the next map beat", addr));
        to_map = 1'b0;
      end
      burst.addr = addr;
      burst.beats = beats;
      burst.to_map = to_map;
      burst.pass = to_map ? (m_reqs.size() ? m_reqs[0].pass : 0) : (q_reqs.size() ? q_reqs[0].pass : 0);
      if (beats != longest_burst(to_map, addr)) begin
        fail($sformatf(
             "AR at %h of %0d beats, where %0d could go", addr, beats, longest_burst(to_map, addr)
             ));
      end
      for (int b = 0; b < beats; b++) begin
        if (to_map) begin
          if (m_reqs.size() == 0 || m_reqs[0].addr != addr + 16 * b) begin
            fail($sformatf("map AR at %h reads beat %0d out of order", addr, b));
            break;
          end
          void'(m_reqs.pop_front());
        end else begin
          if (q_reqs.size() == 0 || q_reqs[0].addr != addr + 16 * b ||
              q_reqs[0].pass != burst.pass) begin
            fail($sformatf("query AR at %h reads beat %0d out of order", addr, b));
            break;
          end
          void'(q_reqs.pop_front());
        end
      end
      if (beats < AXI_MAX_BEATS && (addr + 16 * beats) % 4096 == 0) begin
        if (to_map) seen_m_split++;
        else seen_q_split++;
      end
      if (to_map) begin
        map_requested += beats;
        if (map_requested - pops_done > MAP_FIFO_BEATS) begin
          fail($sformatf(
               "map burst with %0d credits left",
               MAP_FIFO_BEATS - (map_requested - pops_done - beats)
               ));
        end
        if (m_reqs.size() == 0) sweep_expect = 1'b1;
      end else if (MAP_FIFO_BEATS - (map_requested - pops_done) < AXI_MAX_BEATS && m_reqs.size() != 0) begin
        seen_q_credit_bypass++;
      end
      if (MAP_FIFO_BEATS - (map_requested - pops_done) < AXI_MAX_BEATS && m_reqs.size() != 0) begin
        seen_credit_wait++;
      end
      bursts_seen++;
      burst.err_beat = -1;
      burst.bad_id   = plan.err_bad_id;
      if (bursts_seen == plan.err_burst) burst.err_beat = random_range(0, beats - 1);
      if (plan.err_sweep_end && to_map && burst.pass == plan.first_pass && m_reqs.size() == 0) begin
        burst.err_beat = beats - 1;
      end
      if (plan.err_twice && plan.err_burst != 0 && bursts_seen == plan.err_burst + 1) begin
        burst.err_beat = beats - 1;
      end
      issued++;
      if (issued - completed > AXI_MAX_READS)
        fail($sformatf("%0d bursts in flight", issued - completed));
      ar_burst = burst;
    end
    if (arready) begin
      burst_t burst = ar_burst;
      burst.due = now + random_range(plan.lat_min, plan.lat_max);
      rd_queue.push_back(burst);
      ar_held = 1'b0;
    end else begin
      ar_held = 1'b1;
      ar_held_addr = araddr;
      ar_held_len = arlen;
      seen_ar_wait++;
    end
  endtask

  // READ DATA CHANNEL
  // The beat on R in this clock. A failing beat and every later one are dropped,
  // and so is every beat while the stop is raised.
  task automatic take_r();
    if (!cur_valid) begin
      prev_valid = 1'b0;
      prev_err   = 1'b0;
      return;
    end
    if (cur_err) begin
      if (!err_seen) begin
        err_seen = 1'b1;
        err_at = now;
        err_pass = cur_burst.pass;
        err_pass_last = err_pass;
        if (cur_burst.bad_id) seen_err_id++;
        else seen_err_resp++;
      end else begin
        seen_err_twice++;
      end
      err_beats++;
    end
    prev_valid = 1'b1;
    prev_map   = cur_burst.to_map;
    prev_addr  = cur_addr;
    prev_err   = cur_err;
    prev_drop  = err_seen || rd_stop;
    if (cur_last) completed++;
  endtask

  task automatic drive_r();
    if (rd_queue.size() != 0 && rd_queue[0].due <= now + 1 && !chance(plan.gap_pct)) begin
      burst_t burst = rd_queue[0];
      cur_valid = 1'b1;
      cur_burst = burst;
      cur_addr  = burst.addr + 16 * rd_beat;
      cur_err   = (rd_beat == burst.err_beat);
      cur_last  = (rd_beat == burst.beats - 1);
      rvalid <= 1'b1;
      rdata <= beat_data(cur_addr);
      rlast <= cur_last;
      rid <= (cur_err && burst.bad_id) ? 4'd5 : '0;
      if (cur_err && !burst.bad_id) begin
        rresp <= chance(50) ? skr_pkg::AXI_RESP_SLVERR : skr_pkg::AXI_RESP_DECERR;
      end else if (chance(10)) begin
        rresp <= skr_pkg::AXI_RESP_EXOKAY;
        seen_exokay++;
      end else begin
        rresp <= skr_pkg::AXI_RESP_OKAY;
      end
      if (cur_last) begin
        void'(rd_queue.pop_front());
        rd_beat = 0;
      end else begin
        rd_beat++;
      end
    end else begin
      cur_valid = 1'b0;
      cur_err   = 1'b0;
      rvalid <= 1'b0;
      rdata <= 'x;
      rlast <= 1'b0;
      rid <= '0;
      rresp <= '0;
    end
  endtask

  // SEQUENCER
  // Loads, sweeps and pops follow the sequencer's order: sweep p + 1 once sweep p
  // is issued, load p + 1 once pass p's map beats are all popped, and a pass's map
  // beats are popped only once its load is complete.
  // A failing beat still to come, under err_ar_sync
  function automatic bit error_ahead();
    if (!plan.err_ar_sync || err_seen) return 1'b0;
    if (cur_err) return 1'b1;
    foreach (rd_queue[i]) if (rd_queue[i].err_beat >= 0) return 1'b1;
    return 1'b0;
  endfunction

  function automatic bit halted();
    return stopping || err_seen;
  endfunction

  task automatic drive_sequencer();
    load_start  <= 1'b0;
    sweep_start <= 1'b0;
    flush       <= 1'b0;
    map_pop     <= 1'b0;
    if (!job_run) return;

    // Map pops
    if (fifo.size() != 0 && pass_loaded[fifo[0]] && chance(plan.pop_pct)) begin
      pass_popped[fifo[0]]++;
      void'(fifo.pop_front());
      map_pop <= 1'b1;
    end

    // Starts
    if (!halted()) begin
      if (!sweep_active && sweep_next < num_passes) begin
        if (sweep_wait > 0) sweep_wait--;
        else begin
          begin_sweep(sweep_next);
          sweep_next++;
          sweep_wait = random_range(0, 3);
        end
      end
      if (!load_active && load_next < num_passes &&
          (load_next == plan.first_pass || pass_popped[load_next-1] == DESC_BEATS * plan.m_count)) begin
        if (load_wait > 0) load_wait--;
        else begin
          begin_load(load_next);
          load_next++;
          load_wait = random_range(0, 5);
        end
      end
    end

    // Stop
    if (plan.stop_clock != 0 && !stopping && !err_seen && now - job_start == plan.stop_clock &&
        !job_complete()) begin
      stopping = 1'b1;
      stop_at  = now + 1;
      if (issued != completed) seen_stop_busy++;
    end
    rd_stop <= stopping;

    // End of the job
    if (job_complete() || ((stopping && now > stop_at || err_seen) && rd_queue.size() == 0 &&
                           !ar_held && arvalid !== 1'b1 && !cur_valid && issued == completed)) begin
      end_job();
    end else if (now - job_start > JOB_CLOCKS_MAX) begin
      fail("job did not end");
      end_job();
    end
  endtask

  function automatic bit job_complete();
    return !halted() && load_next == num_passes && !load_active && sweep_next == num_passes &&
        !sweep_active && pass_popped[num_passes-1] == DESC_BEATS * plan.m_count &&
        issued == completed;
  endfunction

  task automatic end_job();
    if (!stopping && !err_seen) begin
      int queries_run = plan.q_count - plan.first_pass * plan.pass_size;
      int passes_run = num_passes - plan.first_pass;
      if (delivered_q != DESC_BEATS * queries_run) begin
        fail($sformatf("%0d query beats, expected %0d", delivered_q, DESC_BEATS * queries_run));
      end
      if (delivered_m != DESC_BEATS * plan.m_count * passes_run) begin
        fail($sformatf(
             "%0d map beats, expected %0d", delivered_m, DESC_BEATS * plan.m_count * passes_run));
      end
      if (q_reqs.size() != 0 || m_reqs.size() != 0) fail("beats never requested");
    end
    if (plan.err_burst != 0 && !err_seen && bursts_seen >= plan.err_burst)
      fail("planned error not sent");
    if (plan.measure) begin
      job_rate = real'(delivered_m - WARM_BEATS) / real'(last_map_clock - warm_clock);
      $display("tb_skr_match_rd: %s: %0.3f map beats per clock after the first %0d", plan.name,
               job_rate, WARM_BEATS);
      if (job_rate < plan.rate_aim)
        fail($sformatf("map stream below %0.3f beats per clock", plan.rate_aim));
    end
    flush   <= 1'b1;
    rd_stop <= 1'b0;
    flush_now = 1'b1;
  endtask

  // MAIN LOOP
  always @(posedge clk) begin
    if (!rst_n) begin
      if (rst_seen && (arvalid !== 1'b0 || rready !== 1'b0))
        fail("ARVALID or RREADY high in reset");
      if (!rst_seen && job_run && issued != completed) seen_reset_busy++;
      rst_seen = 1'b1;
      clear_memory();
      clear_job();
      arready <= 1'b0;
      rvalid <= 1'b0;
      rlast <= 1'b0;
      rid <= '0;
      rresp <= '0;
      map_pop <= 1'b0;
      load_start <= 1'b0;
      sweep_start <= 1'b0;
      rd_stop <= 1'b0;
      flush <= 1'b0;
      if (job_run) job_run = 1'b0;
    end else begin
      rst_seen = 1'b0;
      if (rready !== 1'b1) fail("RREADY low out of reset");
      check_outputs();

      // The sweep's last AR and its pulse appear in the same clock.
      sweep_expect = 1'b0;
      check_ar();
      if (sweep_issued !== sweep_expect) begin
        fail($sformatf("sweep issued %b, expected %b", sweep_issued, sweep_expect));
      end
      if (sweep_expect) sweep_active = 1'b0;
      if (rd_idle !== (issued == completed && arvalid === 1'b0)) begin
        fail($sformatf("idle %b with %0d bursts in flight", rd_idle, issued - completed));
      end
      take_r();
      if (map_pop === 1'b1) pops_done++;
      drive_r();
      arready <= error_ahead() ? cur_err : chance(plan.ready_pct);
      // The job's state is cleared with the engine's, at the end of the flush clock.
      if (flush_now) begin
        clear_job();
        job_run   = 1'b0;
        flush_now = 1'b0;
      end
      drive_sequencer();
    end
    now++;
  end

  // TEST LIST
  function automatic plan_t with_traffic(plan_t p, int kind);
    case (kind)
      0: begin
        p.ready_pct = 100;
        p.gap_pct   = 0;
        p.lat_min   = 1;
        p.lat_max   = 8;
      end
      1: begin
        p.ready_pct = 50;
        p.gap_pct   = 30;
        p.lat_min   = 1;
        p.lat_max   = 150;
      end
      default: begin
        p.ready_pct = 90;
        p.gap_pct   = 5;
        p.lat_min   = 32;
        p.lat_max   = 96;
      end
    endcase
    return p;
  endfunction

  function automatic longint near_page_end(longint base);
    return base - (base % 4096) + 4096 - 16 * random_range(1, 40);
  endfunction

  function automatic plan_t random_plan(int index);
    plan_t p;
    int passes;
    int bursts;
    int entries_max;
    int kind = random_range(0, 11);
    p.name = $sformatf("random job %0d", index);
    p.q_count = random_range(1, 120);
    p.pass_size = chance(25) ? 512 : random_range(1, 48);
    case (random_range(
        0, 5
    ))
      0, 1, 2: p.q_stride = 128;
      3: p.q_stride = 144;
      4: p.q_stride = 16 * random_range(9, 300);
      default: p.q_stride = 16 * random_range(4000, 4095);
    endcase
    p.q_base = QUERY_REGION + 16 * longint'(random_range(0, 1 << 22));
    if (chance(50)) p.q_base = near_page_end(p.q_base);
    p.first_pass = 0;
    passes = (p.q_count + p.pass_size - 1) / p.pass_size;
    if (chance(10)) begin
      p.q_count = random_range(60000, 65535);
      p.pass_size = random_range(256, 512);
      p.first_pass = (p.q_count + p.pass_size - 1) / p.pass_size - random_range(1, 2);
      passes = (p.q_count + p.pass_size - 1) / p.pass_size - p.first_pass;
    end
    entries_max = 1200 / passes;
    if (entries_max > 300) entries_max = 300;
    if (entries_max < 2) entries_max = 2;
    p.m_count = random_range(2, entries_max);
    p.m_base  = MAP_REGION + 16 * longint'(random_range(0, 1 << 22));
    if (chance(40)) p.m_base = near_page_end(p.m_base);
    if (chance(15)) p.m_base = ADDR_END - 128 * longint'(p.m_count);
    p = with_traffic(p, random_range(0, 2));
    p.pop_pct = chance(50) ? 100 : random_range(20, 80);
    p.stop_clock = 0;
    p.err_burst = 0;
    p.err_bad_id = 1'b0;
    p.err_twice = 1'b0;
    p.measure = 1'b0;
    p.rate_aim = 0.0;
    p.err_sweep_end = 1'b0;
    p.err_ar_sync = 1'b0;
    bursts = (DESC_BEATS * (p.q_count - p.first_pass * p.pass_size) * ((p.q_stride == DESC_BYTES) ? 1 : 2) + AXI_MAX_BEATS - 1) /
        AXI_MAX_BEATS + passes * ((DESC_BEATS * p.m_count + AXI_MAX_BEATS - 1) / AXI_MAX_BEATS);
    if (kind < 2) begin
      p.stop_clock = random_range(1, 1500);
    end else if (kind < 5) begin
      p.err_burst   = random_range(1, bursts);
      p.err_bad_id  = chance(30);
      p.err_twice   = chance(50);
      p.err_ar_sync = chance(50);
    end
    return p;
  endfunction

  // A job of the given shape with no stop or error, whose every map beat is
  // popped as soon as its pass is loaded
  function automatic plan_t directed_plan(string name, int q_count, int pass_size, int q_stride,
                                          int m_count, longint m_base, int traffic);
    plan_t p = random_plan(0);
    p.name = name;
    p.q_count = q_count;
    p.first_pass = 0;
    p.pass_size = pass_size;
    p.q_stride = q_stride;
    p.m_count = m_count;
    p.m_base = m_base;
    p = with_traffic(p, traffic);
    p.pop_pct = 100;
    p.stop_clock = 0;
    p.err_burst = 0;
    p.err_bad_id = 1'b0;
    p.err_twice = 1'b0;
    p.err_sweep_end = 1'b0;
    p.err_ar_sync = 1'b0;
    p.measure = 1'b0;
    p.rate_aim = 0.0;
    return p;
  endfunction

  task automatic run_job(plan_t p);
    @(negedge clk);
    plan = p;
    job_failed = 1'b0;
    num_passes = (p.q_count + p.pass_size - 1) / p.pass_size;
    for (int i = 0; i < num_passes; i++) begin
      pass_loaded.push_back(1'b0);
      pass_popped.push_back(0);
    end
    job.query_base = addr_t'(p.q_base);
    job.query_stride = STRIDE_W'(p.q_stride);
    job.query_count = query_index_t'(p.q_count);
    job.map_base = addr_t'(p.m_base);
    job.map_count = entry_index_t'(p.m_count);
    job.result_base = '0;
    job.ratio = '0;
    load_next = p.first_pass;
    sweep_next = p.first_pass;
    load_wait = 0;
    sweep_wait = 0;
    job_start = now;
    warm_clock = 0;
    last_map_clock = 0;
    job_run = 1'b1;
    while (job_run) @(negedge clk);
    repeat (random_range(1, 4)) @(negedge clk);
    if (job_failed) failed++;
    else passed++;
  endtask

  task automatic reset_engine(int clocks);
    @(negedge clk);
    rst_n = 1'b0;
    repeat (clocks) @(negedge clk);
    rst_n = 1'b1;
  endtask

  initial begin
    int jobs_wanted;
    int seed;
    plan_t p;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("jobs=%d", jobs_wanted)) jobs_wanted = 40;
    random_seed(seed);
    rst_n = 1'b0;
    job = '0;
    load_pass = '0;
    sweep_pass = '0;
    plan.name = "reset";
    plan.gap_pct = 0;
    plan.ready_pct = 100;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    repeat (2) @(negedge clk);

    // Full rate at one slot row: the map at one beat per clock behind a fixed and
    // a random read latency of 64 clocks on average.
    p = directed_plan("full rate, latency 64", 1, 512, 128, FULL_RATE_ENTRIES, MAP_REGION + 16 * 7,
                      0);
    p.lat_min = 64;
    p.lat_max = 64;
    p.measure = 1'b1;
    p.rate_aim = 1.0;
    run_job(p);
    p.name = "full rate, latency 32 to 96";
    p.lat_min = 32;
    p.lat_max = 96;
    p.rate_aim = RATE_AIM;
    run_job(p);

    // A load behind a full map FIFO: the map bursts of pass 1 wait for credit
    // while the load of pass 1 goes ahead of them.
    run_job(
        directed_plan(
        "load behind a full map FIFO", 80, 40, 144, 100, near_page_end(MAP_REGION + 16 * 5000), 2));

    // The last two passes of a job of 65,535 queries at the widest stride, so the
    // first query's address takes every bit of the product.
    p = directed_plan("tail of the largest job", 65535, 512, 65520, 40, MAP_REGION + 16 * 3, 0);
    p.first_pass = 126;
    run_job(p);

    // The last passes of the same job in a 2 x 1 build, whose pass index takes
    // every bit, with a failing last burst of the first sweep run.
    p = directed_plan("tail of the largest job of two queries a pass", 65535, 2, 128, 10,
                      MAP_REGION + 16 * 9, 2);
    p.first_pass = 32765;
    p.err_sweep_end = 1'b1;
    run_job(p);
    if (err_pass_last != 32765) begin
      $error("tb_skr_match_rd: the sweep-end error did not fail pass 32,765");
      failed++;
    end

    for (int i = 1; i <= jobs_wanted; i++) run_job(random_plan(i));

    // Errors and stops of every kind once more, and a reset in mid-job
    p = random_plan(jobs_wanted + 1);
    p.name = "bad ID twice";
    p.stop_clock = 0;
    p.err_burst = 3;
    p.err_bad_id = 1'b1;
    p.err_twice = 1'b1;
    p.err_ar_sync = 1'b1;
    p = with_traffic(p, 0);
    run_job(p);
    p.name = "error response twice";
    p.err_bad_id = 1'b0;
    run_job(p);

    p = directed_plan("error at the end of a sweep", 60, 30, 128, 100, MAP_REGION + 16 * 7, 2);
    p.err_sweep_end = 1'b1;
    run_job(p);
    if (err_pass_last != 0) begin
      $error("tb_skr_match_rd: the sweep-end error did not fail pass 0");
      failed++;
    end

    p = random_plan(jobs_wanted + 2);
    p.name = "stop with bursts in flight";
    p.err_burst = 0;
    p.stop_clock = 40;
    p = with_traffic(p, 2);
    run_job(p);

    fork
      run_job(directed_plan("reset in mid-job", 100, 50, 144, 200, MAP_REGION + 16 * 300, 2));
      begin
        repeat (300) @(negedge clk);
        reset_engine(3);
      end
    join
    run_job(directed_plan("job after the reset", 30, 16, 128, 50, MAP_REGION + 16 * 11, 1));

    $display("tb_skr_match_rd: 4 KB splits %0d query, %0d map; AR waits %0d; EXOKAY beats %0d",
             seen_q_split, seen_m_split, seen_ar_wait, seen_exokay);
    $display("tb_skr_match_rd: ARs while a map burst lacked credit %0d, query ARs among them %0d",
             seen_credit_wait, seen_q_credit_bypass);
    $display(
        "tb_skr_match_rd: errors %0d by response, %0d by ID, %0d second ones; stops in flight %0d",
        seen_err_resp, seen_err_id, seen_err_twice, seen_stop_busy);
    $display("tb_skr_match_rd: resets with bursts in flight %0d", seen_reset_busy);
    if (seen_q_split == 0 || seen_m_split == 0 || seen_ar_wait == 0 || seen_exokay == 0 ||
        seen_q_credit_bypass == 0 || seen_err_resp == 0 || seen_err_id == 0 || seen_err_twice == 0 ||
        seen_stop_busy == 0 || seen_reset_busy == 0) begin
      $error("tb_skr_match_rd: a scenario was never reached");
      failed++;
    end
    $display("tb_skr_match_rd: %0d passed, %0d failed", passed, failed);
    if (failed != 0) $error("tb_skr_match_rd: FAILED");
    $finish;
  end

endmodule
