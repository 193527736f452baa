// Ratio test, result records, write buffer and the AXI4 write bursts of the results.
module skr_match_out
  import skr_match_pkg::*;
(
    input  logic                                           i_clk,
    input  logic                                           i_rst_n,
    input  job_t                                           i_job,
    input  logic                                           i_flush,
    // PE array
    input  logic                                           i_drain_valid,
    input  drain_t                                         i_drain,
    output logic                                           o_drain_ready,
    // Sequencer and register file
    input  logic                                           i_out_stop,
    output logic                                           o_wr_error,
    output logic                                           o_err_write,
    output skr_pkg::burst_beats_t                          o_cnt_results,
    output skr_pkg::burst_beats_t                          o_cnt_passed,
    output logic                                           o_cnt_pass,
    output logic                                           o_out_idle,
    // AXI write address
    output logic                                           o_axi_awvalid,
    input  logic                                           i_axi_awready,
    output logic                  [          AXI_ID_W-1:0] o_axi_awid,
    output addr_t                                          o_axi_awaddr,
    output logic                  [skr_pkg::AXI_LEN_W-1:0] o_axi_awlen,
    output logic                  [                   2:0] o_axi_awsize,
    output logic                  [                   1:0] o_axi_awburst,
    output logic                                           o_axi_awlock,
    output logic                  [                   3:0] o_axi_awcache,
    output logic                  [                   2:0] o_axi_awprot,
    output logic                  [                   3:0] o_axi_awqos,
    // AXI write data
    output logic                                           o_axi_wvalid,
    input  logic                                           i_axi_wready,
    output beat_t                                          o_axi_wdata,
    output logic                  [        AXI_STRB_W-1:0] o_axi_wstrb,
    output logic                                           o_axi_wlast,
    // AXI write response
    input  logic                                           i_axi_bvalid,
    output logic                                           o_axi_bready,
    input  logic                  [          AXI_ID_W-1:0] i_axi_bid,
    input  logic                  [                   1:0] i_axi_bresp
);

  localparam int unsigned MAX_BURSTS = 8;  // bursts awaiting a response
  localparam int unsigned RESERVED_W = $clog2(WRITE_BUFFER_BEATS + 1);
  localparam int unsigned OWED_W = $clog2(MAX_BURSTS * AXI_MAX_BEATS + 1);
  localparam int unsigned B_COUNT_W = $clog2(MAX_BURSTS + 1);
  localparam int unsigned LOW_W = 16;  // zero bits of d1 x 65,536
  localparam int unsigned DIGIT_W = 4;
  localparam int unsigned DIGIT_VALUES = 1 << DIGIT_W;
  localparam int unsigned NUM_DIGITS = 6;  // of d2, in pairs
  localparam int unsigned NUM_PAIRS = NUM_DIGITS / 2;
  localparam int unsigned SMALL_DIGITS = 4;  // table entries built from R and 2 R
  localparam int unsigned SMALL_W = RATIO_W + 2;
  localparam int unsigned PART_W = RATIO_W + DIGIT_W;  // R x digit
  localparam int unsigned PAIR_SUM_W = PART_W + DIGIT_W + 1;
  localparam int unsigned SUM_W = PAIR_SUM_W + 2 * DIGIT_W + 1;
  localparam int unsigned DIFF_W = PAIR_SUM_W + 1;  // signed
  localparam int unsigned BEAT_LSB = $clog2(BEAT_BYTES);
  localparam int unsigned ADDR_LOW_W = 20;  // address bits 23:4
  localparam int unsigned ADDR_HIGH_W = AXI_ADDR_W - BEAT_LSB - ADDR_LOW_W;
  localparam logic [3:0] AXI_CACHE_MODIFIABLE = 4'b0011;

  typedef skr_pkg::burst_beats_t burst_beats_t;

  // A buffered result, with the flag that ends its burst
  typedef struct packed {
    logic         burst_end;
    logic         passed;
    nn_t          nn;
    query_index_t query;
  } entry_t;

  // A closed burst on its way to AW and then to its response
  typedef struct packed {
    burst_beats_t beats;
    burst_beats_t passed;
    logic         pass_end;
  } burst_t;

  logic unused_settings;

  assign unused_settings = ^{i_job.query_base, i_job.query_stride, i_job.query_count,
                             i_job.map_base, i_job.map_count, i_job.result_base[BEAT_LSB-1:0]};

  // JOB SETTINGS
  // Local copies keep the settings port out of the multiply and the address add. The
  // copy lags the port by a clock, and the first result of a job comes far later.
  logic [RATIO_W-1:0] ratio_r;
  logic [AXI_ADDR_W-1:BEAT_LSB] result_base_r;

  always_ff @(posedge i_clk) begin
    ratio_r       <= i_job.ratio;
    result_base_r <= i_job.result_base[AXI_ADDR_W-1:BEAT_LSB];
  end

  // CAPTURE
  // The ready is decided a clock ahead from the room that is not yet promised, so
  // every result that the array sends while it is high has a place.
  logic                          drain_ready_r;
  logic                          take;
  logic         [RESERVED_W-1:0] reserved_r;
  logic         [RESERVED_W-1:0] reserved_nxt;
  logic                          buf_pop;
  query_index_t                  next_query_r;
  logic                          s1_valid_r;
  drain_t                        s1_drain_r;
  query_index_t                  s1_query_r;

  assign take = i_drain_valid && drain_ready_r;
  assign reserved_nxt = reserved_r + RESERVED_W'(take) - RESERVED_W'(buf_pop);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      drain_ready_r <= 1'b0;
      reserved_r    <= '0;
      next_query_r  <= '0;
      s1_valid_r    <= 1'b0;
    end else begin
      drain_ready_r <= (reserved_nxt < RESERVED_W'(WRITE_BUFFER_BEATS));
      reserved_r    <= reserved_nxt;
      next_query_r  <= next_query_r + QUERY_COUNT_W'(take);
      s1_valid_r    <= take;
    end
  end

  always_ff @(posedge i_clk) begin
    if (take) begin
      s1_drain_r <= i_drain;
      s1_query_r <= next_query_r;
    end
  end

  assign o_drain_ready = drain_ready_r;

  // RATIO TABLE
  // R x d2 is summed from R x k, k = 0 to 15, for each 4-bit digit of d2. The table
  // depends on the ratio alone, so it is built while the job starts and only table
  // reads and adds of at most 25 bits are left on the way of a result.
  logic [SMALL_W-1:0] ratio_small_r[SMALL_DIGITS];  // R x j, j = 0 to 3
  logic [ PART_W-1:0] ratio_table_r[DIGIT_VALUES];

  always_ff @(posedge i_clk) begin
    for (int j = 0; j < SMALL_DIGITS; j++) begin
      ratio_small_r[j] <= ((j & 1) != 0 ? SMALL_W'(ratio_r) : '0) +
          ((j & 2) != 0 ? SMALL_W'(ratio_r) << 1 : '0);
    end
    for (int k = 0; k < DIGIT_VALUES; k++) begin
      ratio_table_r[k] <= PART_W'(ratio_small_r[k%SMALL_DIGITS]) +
          (PART_W'(ratio_small_r[k/SMALL_DIGITS]) << 2);
    end
  end

  // RATIO TEST
  // d1 x 65,536 < R x d2 is taken in three stages: the digit products, their sums in
  // pairs U0 to U2, and then V = U0 + 256 U1 beside W = d1 - U2, so that the test
  // becomes W x 65,536 < V.
  typedef struct packed {
    drain_t       drain;
    query_index_t query;
  } held_t;

  logic                                 s2_valid_r;
  held_t                                s2_held_r;
  logic        [            PART_W-1:0] s2_part_r       [NUM_DIGITS];
  logic                                 s3_valid_r;
  held_t                                s3_held_r;
  logic        [        PAIR_SUM_W-1:0] s3_pair_r       [ NUM_PAIRS];
  logic                                 s4_valid_r;
  held_t                                s4_held_r;
  logic        [             SUM_W-1:0] s4_sum_r;  // V
  logic signed [            DIFF_W-1:0] s4_diff_r;  // W
  logic                                 s5_valid_r;
  entry_t                               s5_entry_r;
  logic        [NUM_DIGITS*DIGIT_W-1:0] second_digits;
  logic signed [            DIFF_W-1:0] sum_high;
  logic                                 test_pass;

  assign second_digits = (NUM_DIGITS * DIGIT_W)'(s1_drain_r.nn.second_dist);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      s2_valid_r <= 1'b0;
      s3_valid_r <= 1'b0;
      s4_valid_r <= 1'b0;
      s5_valid_r <= 1'b0;
    end else begin
      s2_valid_r <= s1_valid_r;
      s3_valid_r <= s2_valid_r;
      s4_valid_r <= s3_valid_r;
      s5_valid_r <= s4_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    s2_held_r <= '{drain: s1_drain_r, query: s1_query_r};
    for (int digit = 0; digit < NUM_DIGITS; digit++) begin
      s2_part_r[digit] <= ratio_table_r[second_digits[digit*DIGIT_W+:DIGIT_W]];
    end

    s3_held_r <= s2_held_r;
    for (int pair = 0; pair < NUM_PAIRS; pair++) begin
      s3_pair_r[pair] <= PAIR_SUM_W'(s2_part_r[2*pair]) + (PAIR_SUM_W'(s2_part_r[2*pair+1]) << DIGIT_W);
    end

    s4_held_r <= s3_held_r;
    s4_sum_r  <= SUM_W'(s3_pair_r[0]) + (SUM_W'(s3_pair_r[1]) << (2 * DIGIT_W));
    s4_diff_r <= DIFF_W'(s3_held_r.drain.nn.best_dist) - DIFF_W'(s3_pair_r[2]);
  end

  // W x 65,536 < V compares W with the high part of V, with a tie broken by the low
  // part. A negative W passes, since the high part is never negative.
  assign sum_high = DIFF_W'(s4_sum_r[SUM_W-1:LOW_W]);
  assign test_pass = (sum_high > s4_diff_r) ||
      ((sum_high == s4_diff_r) && (s4_sum_r[LOW_W-1:0] != '0));

  // BURST RULE
  // A burst opens at the first result not yet in one, takes at most 16 beats up to
  // the end of its 4 KB page, and closes early at the last result of a pass. The
  // rule is applied as a result enters s5, so the buffer and the burst queue are
  // written from flops.
  burst_beats_t        open_beats_r;  // results in the open burst
  burst_beats_t        open_limit_r;
  burst_beats_t        open_passed_r;
  skr_pkg::page_beat_t page_beat;
  burst_beats_t        limit;
  burst_beats_t        beats;
  burst_beats_t        passed;
  logic                burst_close;
  logic                s5_close_r;
  burst_t              s5_burst_r;

  assign page_beat = result_base_r[BEAT_LSB+:skr_pkg::PAGE_BEAT_W] +
      s4_held_r.query[skr_pkg::PAGE_BEAT_W-1:0];
  assign limit = (open_beats_r == '0) ? skr_pkg::burst_beats(
      page_beat, skr_pkg::BEATS_LEFT_W'(AXI_MAX_BEATS)
  ) : open_limit_r;
  assign beats = open_beats_r + 1'b1;
  assign passed = open_passed_r + burst_beats_t'(test_pass);
  assign burst_close = s4_held_r.drain.last || (beats == limit);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      open_beats_r  <= '0;
      open_limit_r  <= '0;
      open_passed_r <= '0;
    end else if (s4_valid_r) begin
      open_beats_r  <= burst_close ? '0 : beats;
      open_limit_r  <= limit;
      open_passed_r <= burst_close ? '0 : passed;
    end
  end

  always_ff @(posedge i_clk) begin
    s5_entry_r.burst_end <= burst_close;
    s5_entry_r.passed <= test_pass;
    s5_entry_r.nn <= s4_held_r.drain.nn;
    s5_entry_r.query <= s4_held_r.query;
    s5_close_r <= burst_close;
    s5_burst_r <= '{beats: beats, passed: passed, pass_end: s4_held_r.drain.last};
  end

  // WRITE BUFFER
  logic                    buf_full;
  logic                    buf_empty;
  logic   [RESERVED_W-1:0] buf_count;
  entry_t                  buf_head;

  skr_fifo #(
      .DEPTH(WRITE_BUFFER_BEATS),
      .WIDTH($bits(entry_t))
  ) u_buffer (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_flush(i_flush),
      .i_push (s5_valid_r),
      .i_data (s5_entry_r),
      .o_full (buf_full),
      .i_pop  (buf_pop),
      .o_data (buf_head),
      .o_empty(buf_empty),
      .o_count(buf_count)
  );

  // CLOSED BURSTS
  // Every closed burst still has a beat in the buffer, so the queue never holds more
  // bursts than the buffer holds beats. The burst at its head waits in a register of
  // its own, so the address add of a grant starts from flops.
  logic   burst_q_full;
  logic   burst_q_empty;
  burst_t burst_q_head;
  logic   next_valid_r;  // the burst to start next
  burst_t next_r;
  logic   next_load;
  logic   next_valid_nxt;
  logic   grant;

  // Its occupancy is not needed.
  /* verilator lint_off PINCONNECTEMPTY */
  skr_fifo #(
      .DEPTH(WRITE_BUFFER_BEATS),
      .WIDTH($bits(burst_t))
  ) u_bursts (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_flush(i_flush),
      .i_push (s5_valid_r && s5_close_r),
      .i_data (s5_burst_r),
      .o_full (burst_q_full),
      .i_pop  (next_load),
      .o_data (burst_q_head),
      .o_empty(burst_q_empty),
      .o_count()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // WRITE ADDRESS
  // After a stop or a failed response no new burst starts. A burst whose AWVALID
  // has risen is completed.
  logic                                  block;
  logic                                  resp_q_full;
  logic                                  resp_q_empty;
  logic         [         B_COUNT_W-1:0] resp_q_count;
  burst_t                                resp_q_head;
  logic                                  wr_error_r;
  logic                                  wr_error_nxt;
  logic                                  awvalid_r;
  logic                                  awvalid_nxt;
  addr_t                                 awaddr_r;
  logic         [skr_pkg::AXI_LEN_W-1:0] awlen_r;
  query_index_t                          aw_query_r;  // first result of the next burst to start
  logic                                  aw_done;

  assign block = i_out_stop || wr_error_r;
  assign grant = next_valid_r && !resp_q_full && !block && (!awvalid_r || i_axi_awready);
  assign aw_done = awvalid_r && i_axi_awready;
  assign next_load = !burst_q_empty && (!next_valid_r || grant);
  assign next_valid_nxt = next_load || (next_valid_r && !grant);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) next_valid_r <= 1'b0;
    else next_valid_r <= next_valid_nxt;
  end

  always_ff @(posedge i_clk) begin
    if (next_load) next_r <= burst_q_head;
  end

  always_comb begin
    awvalid_nxt = awvalid_r;
    if (aw_done) awvalid_nxt = 1'b0;
    if (grant) awvalid_nxt = 1'b1;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      awvalid_r  <= 1'b0;
      aw_query_r <= '0;
    end else begin
      awvalid_r <= awvalid_nxt;
      if (grant) aw_query_r <= aw_query_r + QUERY_COUNT_W'(next_r.beats);
    end
  end

  // The address add is split at bit 24, where the high part of the base either
  // passes or takes the carry from a copy made a clock ahead.
  logic [ADDR_LOW_W:0] addr_low;
  logic [ADDR_HIGH_W-1:0] base_high;
  logic [ADDR_HIGH_W-1:0] base_high_inc_r;

  assign base_high = result_base_r[AXI_ADDR_W-1-:ADDR_HIGH_W];
  assign addr_low = (ADDR_LOW_W + 1)'(result_base_r[BEAT_LSB+:ADDR_LOW_W]) +
      (ADDR_LOW_W + 1)'(aw_query_r);

  always_ff @(posedge i_clk) begin
    base_high_inc_r <= base_high + 1'b1;
  end

  always_ff @(posedge i_clk) begin
    if (grant) begin
      awaddr_r <= {
        addr_low[ADDR_LOW_W] ? base_high_inc_r : base_high, addr_low[ADDR_LOW_W-1:0], BEAT_LSB'(0)
      };
      awlen_r <= skr_pkg::AXI_LEN_W'(next_r.beats - 1'b1);
    end
  end

  assign o_axi_awvalid = awvalid_r;
  assign o_axi_awid    = skr_pkg::AXI_WRITE_ID;
  assign o_axi_awaddr  = awaddr_r;
  assign o_axi_awlen   = awlen_r;
  assign o_axi_awsize  = skr_pkg::AXI_SIZE_16B;
  assign o_axi_awburst = skr_pkg::AXI_BURST_INCR;
  assign o_axi_awlock  = 1'b0;
  assign o_axi_awcache = AXI_CACHE_MODIFIABLE;
  assign o_axi_awprot  = '0;
  assign o_axi_awqos   = '0;

  // WRITE DATA
  // The beats of a burst are released at its grant and do not wait for AWREADY,
  // because a subordinate may hold AWREADY until it sees WVALID. The register slice
  // that drives the port puts the first WVALID a clock or more after its AWVALID.
  logic    [  OWED_W-1:0] w_credit_r;  // beats of started bursts still in the buffer
  logic    [  OWED_W-1:0] w_left_r;  // beats of started bursts not yet taken on W
  logic                   w_slot_ready;
  logic                   w_done;
  logic                   w_push;
  logic    [AXI_DATA_W:0] w_word;
  logic    [AXI_DATA_W:0] w_port;
  result_t                record;

  assign w_push  = (w_credit_r != '0) && !buf_empty;
  assign buf_pop = w_push && w_slot_ready;
  assign w_done  = o_axi_wvalid && i_axi_wready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      w_credit_r <= '0;
      w_left_r   <= '0;
    end else begin
      w_credit_r <= w_credit_r - OWED_W'(buf_pop) + (grant ? OWED_W'(next_r.beats) : '0);
      w_left_r   <= w_left_r - OWED_W'(w_done) + (grant ? OWED_W'(next_r.beats) : '0);
    end
  end

  always_comb begin
    record                  = '0;
    record.query            = buf_head.query;
    record.best_index       = 24'(buf_head.nn.best_index);
    record.second_index     = 24'(buf_head.nn.second_index);
    record.best_dist        = 24'(buf_head.nn.best_dist);
    record.second_dist      = 24'(buf_head.nn.second_dist);
    record.flags[FLAG_PASS] = buf_head.passed;
  end

  assign w_word = {buf_head.burst_end, record};

  skr_skid #(
      .WIDTH(AXI_DATA_W + 1)
  ) u_w_slice (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_flush(i_flush),
      .i_valid(w_push),
      .o_ready(w_slot_ready),
      .i_data (w_word),
      .o_valid(o_axi_wvalid),
      .i_ready(i_axi_wready),
      .o_data (w_port)
  );

  assign o_axi_wlast = w_port[AXI_DATA_W];
  assign o_axi_wdata = w_port[AXI_DATA_W-1:0];
  assign o_axi_wstrb = '1;

  // WRITE RESPONSE
  // Responses come in AW order, one per burst. Counts stop at the first failure.
  logic         b_take;
  logic         b_ok;
  logic         err_write_r;
  logic         cnt_pass_r;
  burst_beats_t cnt_results_r;
  burst_beats_t cnt_passed_r;
  logic         idle_r;
  logic         idle_nxt;

  // Responses are taken in every clock out of reset.
  assign o_axi_bready = i_rst_n;
  assign b_take = i_axi_bvalid && i_rst_n;
  assign b_ok = ((i_axi_bresp == skr_pkg::AXI_RESP_OKAY) ||
                 (i_axi_bresp == skr_pkg::AXI_RESP_EXOKAY)) &&
      (i_axi_bid == skr_pkg::AXI_WRITE_ID);
  assign wr_error_nxt = wr_error_r || (b_take && !b_ok);

  skr_fifo #(
      .DEPTH(MAX_BURSTS),
      .WIDTH($bits(burst_t))
  ) u_responses (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_flush(i_flush),
      .i_push (grant),
      .i_data (next_r),
      .o_full (resp_q_full),
      .i_pop  (b_take),
      .o_data (resp_q_head),
      .o_empty(resp_q_empty),
      .o_count(resp_q_count)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      wr_error_r    <= 1'b0;
      err_write_r   <= 1'b0;
      cnt_results_r <= '0;
      cnt_passed_r  <= '0;
      cnt_pass_r    <= 1'b0;
    end else begin
      wr_error_r    <= wr_error_nxt;
      err_write_r   <= b_take && !b_ok;
      cnt_results_r <= '0;
      cnt_passed_r  <= '0;
      cnt_pass_r    <= 1'b0;
      if (b_take && !wr_error_nxt) begin
        cnt_results_r <= resp_q_head.beats;
        cnt_passed_r  <= resp_q_head.passed;
        cnt_pass_r    <= resp_q_head.pass_end;
      end
    end
  end

  assign o_wr_error = wr_error_r;
  assign o_err_write = err_write_r;
  assign o_cnt_results = cnt_results_r;
  assign o_cnt_passed = cnt_passed_r;
  assign o_cnt_pass = cnt_pass_r;

  // IDLE
  // Taken from the state of the next clock, so a burst that starts in this clock is
  // never reported idle. A closed burst counts as pending until a stop or an error
  // means that it will never start. No burst can start while the unit may become
  // idle, so the state of the next clock is found without the grant.
  logic quiet;
  logic nothing_pending;

  assign quiet = !awvalid_r && (w_left_r == OWED_W'(w_done)) &&
      (resp_q_count == B_COUNT_W'(b_take));
  assign nothing_pending = !next_valid_r && burst_q_empty && !(s5_valid_r && s5_close_r);
  assign idle_nxt = quiet && (block || nothing_pending);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) idle_r <= 1'b1;
    else idle_r <= idle_nxt;
  end

  assign o_out_idle = idle_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  logic [OWED_W-1:0] w_allowed_r;  // W beats of presented AWs not yet taken
  logic [skr_pkg::AXI_LEN_W:0] w_beat_r;  // beat of the burst at the head of W
  logic [skr_pkg::AXI_LEN_W-1:0] w_len_q[$];
  logic aw_wait;
  logic aw_wait_r;
  logic aw_new;  // AWVALID of a burst presented for the first time
  logic [AXI_ADDR_W+skr_pkg::AXI_LEN_W:0] aw_word;

  assign aw_wait = awvalid_r && !i_axi_awready;
  assign aw_new  = awvalid_r && !aw_wait_r;
  assign aw_word = {awvalid_r, awaddr_r, awlen_r};

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      w_allowed_r <= '0;
      w_beat_r    <= '0;
      aw_wait_r   <= 1'b0;
      w_len_q.delete();
    end else begin
      w_allowed_r <= w_allowed_r + (aw_new ? OWED_W'(awlen_r) + 1'b1 : '0) - OWED_W'(w_done);
      aw_wait_r   <= aw_wait;
      if (aw_new) w_len_q.push_back(awlen_r);
      if (w_done) begin
        if (o_axi_wlast) begin
          w_beat_r <= '0;
          void'(w_len_q.pop_front());
        end else begin
          w_beat_r <= w_beat_r + 1'b1;
        end
      end
    end
  end

  a_drain_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_drain_valid && !o_drain_ready && i_rst_n && !i_flush |=> i_drain_valid && $stable(
      i_drain
  ))
  else $error("skr_match_out: drained result changed before it was taken");

  a_ratio_table_settled :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      s1_valid_r |-> (ratio_r == i_job.ratio) &&
      (ratio_table_r[DIGIT_VALUES-1] == PART_W'(DIGIT_VALUES - 1) * PART_W'(ratio_r)))
  else $error("skr_match_out: result taken before the ratio table was built for the job");

  a_aw_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rst_n && aw_wait |=> $stable(aw_word))
  else $error("skr_match_out: AW changed before it was accepted");

  a_aw_page :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      awvalid_r |-> (9'(awaddr_r[11:4]) + 9'(awlen_r) < 9'(skr_pkg::PAGE_BEATS)) &&
      (awlen_r < skr_pkg::AXI_LEN_W'(AXI_MAX_BEATS)))
  else $error("skr_match_out: write burst crosses a 4 KB page or exceeds 16 beats");

  a_w_after_awvalid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_axi_wvalid |-> (w_allowed_r != '0) || aw_new)
  else $error("skr_match_out: WVALID before the AWVALID of its burst");

  a_w_last :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      w_done |-> ((w_len_q.size() != 0) || aw_new) &&
      (o_axi_wlast == (w_beat_r == {1'b0, (w_len_q.size() != 0) ? w_len_q[0] : awlen_r})))
  else $error("skr_match_out: WLAST does not end the burst of its AW");

  a_credit_in_buffer :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (w_credit_r != '0) |-> (OWED_W'(buf_count) >= w_credit_r))
  else $error("skr_match_out: started burst with beats missing from the buffer");

  a_burst_whole :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      grant |-> (OWED_W'(buf_count) >= w_credit_r + OWED_W'(next_r.beats)))
  else $error("skr_match_out: burst started before all its beats were buffered");

  a_responses_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) resp_q_count <= B_COUNT_W'(MAX_BURSTS))
  else $error("skr_match_out: more bursts awaiting a response than allowed");

  a_response_owed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) b_take |-> !resp_q_empty)
  else $error("skr_match_out: write response with no burst");

  a_reserved :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      reserved_r == RESERVED_W'(buf_count) + RESERVED_W'(s1_valid_r) + RESERVED_W'(s2_valid_r) +
      RESERVED_W'(s3_valid_r) + RESERVED_W'(s4_valid_r) + RESERVED_W'(s5_valid_r))
  else $error("skr_match_out: reserved room does not match the results held");

  a_buffer_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) s5_valid_r |-> !buf_full)
  else $error("skr_match_out: write buffer overflow");

  a_burst_queue_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      s5_valid_r && s5_close_r |-> !burst_q_full)
  else $error("skr_match_out: burst queue overflow");

  a_idle_quiet :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_out_idle |-> !o_axi_awvalid && !o_axi_wvalid && resp_q_empty)
  else $error("skr_match_out: idle with a burst under way");
`endif

endmodule
