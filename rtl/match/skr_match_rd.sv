// AXI read bursts of the matcher's query loads and map sweeps, with R beats routed by tag.
module skr_match_rd
  import skr_match_pkg::*;
(
    input  logic                                 i_clk,
    input  logic                                 i_rst_n,
    // The result region, the ratio and Q are for other units.
    /* verilator lint_off UNUSEDSIGNAL */
    input  job_t                                 i_job,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                                 i_flush,
    input  logic                                 i_load_start,
    input  pass_t                                i_load_pass,
    input  logic                                 i_sweep_start,
    input  pass_index_t                          i_sweep_pass,
    output logic                                 o_sweep_issued,
    output logic                                 o_qbeat_valid,
    output beat_t                                o_qbeat_data,
    output logic                                 o_mbeat_valid,
    output beat_t                                o_mbeat_data,
    input  logic                                 i_map_pop,
    input  logic                                 i_rd_stop,
    output logic                                 o_rd_error,
    output pass_index_t                          o_rd_error_pass,
    output logic                                 o_err_read,
    output logic                                 o_rd_idle,
    output logic                                 o_axi_arvalid,
    input  logic                                 i_axi_arready,
    output logic        [          AXI_ID_W-1:0] o_axi_arid,
    output addr_t                                o_axi_araddr,
    output logic        [skr_pkg::AXI_LEN_W-1:0] o_axi_arlen,
    output logic        [                   2:0] o_axi_arsize,
    output logic        [                   1:0] o_axi_arburst,
    output logic                                 o_axi_arlock,
    output logic        [                   3:0] o_axi_arcache,
    output logic        [                   2:0] o_axi_arprot,
    output logic        [                   3:0] o_axi_arqos,
    input  logic                                 i_axi_rvalid,
    output logic                                 o_axi_rready,
    input  logic        [          AXI_ID_W-1:0] i_axi_rid,
    input  beat_t                                i_axi_rdata,
    // OKAY and EXOKAY differ in bit 0 alone, and both succeed.
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic        [                   1:0] i_axi_rresp,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                                 i_axi_rlast
);

  localparam int unsigned BEAT_LSB = $clog2(BEAT_BYTES);
  localparam int unsigned PAGE_W = AXI_ADDR_W - $clog2(skr_pkg::AXI_BOUNDARY);
  localparam int unsigned PAGE_BEAT_W = skr_pkg::PAGE_BEAT_W;
  localparam int unsigned LAST_BEAT_W = $clog2(AXI_MAX_BEATS);
  localparam int unsigned LOAD_BEATS_W = PASS_QUERIES_W + BEAT_INDEX_W;  // 8 Q_p
  localparam int unsigned SWEEP_BEATS_W = MAP_COUNT_W + BEAT_INDEX_W;  // 8 N
  localparam int unsigned LEFT_W = skr_pkg::BEATS_LEFT_W;
  localparam int unsigned CREDIT_W = $clog2(MAP_FIFO_BEATS + 1);
  localparam int unsigned TAG_COUNT_W = $clog2(AXI_MAX_READS + 1);
  localparam int unsigned PRODUCT_W = QUERY_COUNT_W + STRIDE_W;
  localparam int unsigned BASE_SPLIT = 20;
  localparam int unsigned LOAD_STEPS = 5;  // partials, pair sums, product, low sum, high sum
  localparam int unsigned DIGIT_W = 4;  // stride bits of one partial product
  localparam int unsigned NUM_PARTIALS = STRIDE_W / DIGIT_W;
  localparam int unsigned PARTIAL_W = QUERY_COUNT_W + DIGIT_W;
  localparam int unsigned PAIR_SUM_W = PARTIAL_W + DIGIT_W;
  localparam int unsigned NUM_SOURCES = 2;
  localparam int unsigned SRC_QUERY = 0;
  localparam int unsigned SRC_MAP = 1;
  localparam logic [3:0] AXI_CACHE_MODIFIABLE = 4'b0011;

  typedef logic [PAGE_W-1:0] page_t;
  typedef logic [AXI_ADDR_W-BEAT_LSB-1:0] beat_addr_t;  // address bits 39:4

  typedef enum logic {
    DEST_QUERY = 1'b0,
    DEST_MAP   = 1'b1
  } dest_e;

  typedef struct packed {
    dest_e                  dest;
    logic [LAST_BEAT_W-1:0] last_beat;  // beats - 1
    pass_index_t            pass;
  } tag_t;

  localparam int unsigned TAG_W = $bits(tag_t);

  logic issue;
  logic q_take;
  logic m_take;
  logic [NUM_SOURCES-1:0] cur_empty;  // nothing left to issue

  // LOAD ADDRESS
  // The pass's first query is at Q_BASE + first_query x Q_STRIDE. The multiply
  // takes three stages, as four 16 x 4 partial products summed in pairs, and each
  // half of the 40-bit add takes one more. A partial product is written as adds of
  // shifted copies, which synthesis builds with fast adders, where it would build a
  // multiply with a ripple final adder.
  function automatic logic [PARTIAL_W-1:0] times_digit(input query_index_t value,
                                                       input logic [DIGIT_W-1:0] digit);
    logic [DIGIT_W-1:0][PARTIAL_W-1:0] shifted;
    for (int k = 0; k < DIGIT_W; k++) shifted[k] = digit[k] ? PARTIAL_W'(value) << k : '0;
    return (shifted[0] + shifted[1]) + (shifted[2] + shifted[3]);
  endfunction

  /* verilator lint_off UNUSEDSIGNAL */
  pass_t load_pass_r;  // U and the last-pass flag are not needed here
  /* verilator lint_on UNUSEDSIGNAL */
  logic [LOAD_STEPS-1:0] load_step_r;
  logic [PRODUCT_W-1:0] product_r;
  logic [PARTIAL_W-1:0] partial_r[NUM_PARTIALS];
  logic [PAIR_SUM_W-1:0] pair_sum_r[NUM_PARTIALS/2];
  addr_t base_r;
  logic [BASE_SPLIT:0] first_low_r;
  logic [STRIDE_W-1:0] stride_r;
  logic contig_r;  // a stride of 128 bytes, so the pass is one span

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) load_step_r <= '0;
    else load_step_r <= {load_step_r[LOAD_STEPS-2:0], i_load_start};
  end

  always_ff @(posedge i_clk) begin
    if (i_load_start) begin
      load_pass_r <= i_load_pass;
      stride_r <= i_job.query_stride;
      base_r <= i_job.query_base;
      contig_r <= (i_job.query_stride == STRIDE_W'(DESC_BYTES));
    end
    if (load_step_r[0]) begin
      for (int d = 0; d < NUM_PARTIALS; d++) begin
        partial_r[d] <= times_digit(load_pass_r.first_query, stride_r[d*DIGIT_W+:DIGIT_W]);
      end
    end
    if (load_step_r[1]) begin
      for (int d = 0; d < NUM_PARTIALS / 2; d++) begin
        pair_sum_r[d] <= PAIR_SUM_W'(partial_r[2*d]) + (PAIR_SUM_W'(partial_r[2*d+1]) << DIGIT_W);
      end
    end
    if (load_step_r[2]) begin
      product_r <= PRODUCT_W'(pair_sum_r[0]) + (PRODUCT_W'(pair_sum_r[1]) << (2 * DIGIT_W));
    end
    if (load_step_r[3]) begin
      first_low_r <= {1'b0, base_r[BASE_SPLIT-1:0]} + {1'b0, product_r[BASE_SPLIT-1:0]};
    end
  end

  // QUERY SEGMENTS
  // A segment is a run of consecutive beats: the whole pass at a stride of 128 bytes,
  // otherwise one query. The next query's address is summed over two clocks, so a
  // segment starts at most every other clock.
  addr_t                      seg_addr_r;
  logic  [PASS_QUERIES_W-1:0] segs_left_r;
  logic                       seg_ready_r;  // seg_addr_r holds the next segment
  logic  [        STRIDE_W:0] step_low_r;
  logic  [  LOAD_BEATS_W-1:0] seg_beats;
  logic                       seg_load;

  assign seg_beats = contig_r ? LOAD_BEATS_W'({load_pass_r.queries, BEAT_INDEX_W'(0)}) :
      LOAD_BEATS_W'(DESC_BEATS);
  assign seg_load = seg_ready_r && (segs_left_r != '0) && cur_empty[SRC_QUERY];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      segs_left_r <= '0;
      seg_ready_r <= 1'b0;
    end else if (load_step_r[LOAD_STEPS-1]) begin
      segs_left_r <= contig_r ? PASS_QUERIES_W'(1) : load_pass_r.queries;
      seg_ready_r <= 1'b1;
    end else if (seg_load) begin
      segs_left_r <= segs_left_r - 1'b1;
      seg_ready_r <= 1'b0;
    end else if (segs_left_r != '0) begin
      seg_ready_r <= 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    step_low_r <= {1'b0, seg_addr_r[STRIDE_W-1:0]} + {1'b0, stride_r};
    if (load_step_r[LOAD_STEPS-1]) begin
      seg_addr_r <= {
        base_r[AXI_ADDR_W-1:BASE_SPLIT] +
            (AXI_ADDR_W - BASE_SPLIT)'(product_r[PRODUCT_W-1:BASE_SPLIT]) +
            (AXI_ADDR_W - BASE_SPLIT)'(first_low_r[BASE_SPLIT]),
        first_low_r[BASE_SPLIT-1:0]
      };
    end else if (!seg_ready_r && (segs_left_r != '0)) begin
      seg_addr_r <= {
        seg_addr_r[AXI_ADDR_W-1:STRIDE_W] + (AXI_ADDR_W - STRIDE_W)'(step_low_r[STRIDE_W]),
        step_low_r[STRIDE_W-1:0]
      };
    end
  end

  // BURST CURSORS
  // Each source walks its span in bursts cut at 16 beats, at the span's end and at
  // a 4 KB boundary, and holds its next burst in a candidate register. A sweep is
  // one span of 8 N beats from M_BASE, so the map source needs no adder.
  pass_index_t                               sweep_pass_r;
  logic                  [  NUM_SOURCES-1:0] cur_load;
  beat_addr_t                                cur_load_addr [NUM_SOURCES];
  logic                  [SWEEP_BEATS_W-1:0] cur_load_beats[NUM_SOURCES];
  logic                  [  NUM_SOURCES-1:0] cur_take;
  logic                  [  NUM_SOURCES-1:0] cand_valid;
  beat_addr_t                                cand_addr     [NUM_SOURCES];
  skr_pkg::burst_beats_t                     cand_len      [NUM_SOURCES];
  // Only a sweep reports its last burst.
  /* verilator lint_off UNUSEDSIGNAL */
  logic                  [  NUM_SOURCES-1:0] cand_last;
  /* verilator lint_on UNUSEDSIGNAL */

  assign cur_load[SRC_QUERY] = seg_load;
  assign cur_load_addr[SRC_QUERY] = seg_addr_r[AXI_ADDR_W-1:BEAT_LSB];
  assign cur_load_beats[SRC_QUERY] = SWEEP_BEATS_W'(seg_beats);
  assign cur_take[SRC_QUERY] = q_take;
  assign cur_load[SRC_MAP] = i_sweep_start;
  assign cur_load_addr[SRC_MAP] = i_job.map_base[AXI_ADDR_W-1:BEAT_LSB];
  assign cur_load_beats[SRC_MAP] = {i_job.map_count, BEAT_INDEX_W'(0)};
  assign cur_take[SRC_MAP] = m_take;

  always_ff @(posedge i_clk) begin
    if (i_sweep_start) sweep_pass_r <= i_sweep_pass;
  end

  for (genvar s = 0; s < NUM_SOURCES; s++) begin : g_cursor
    page_t                                     page_r;
    skr_pkg::page_beat_t                       beat_r;
    logic                  [SWEEP_BEATS_W-1:0] left_r;
    logic                  [       LEFT_W-1:0] left_sat;
    skr_pkg::burst_beats_t                     len;
    skr_pkg::burst_beats_t                     len_r;  // the burst at the cursor
    logic                                      ends_r;  // and it ends the span
    logic                                      len_ready_r;
    logic                  [    PAGE_BEAT_W:0] beat_sum;
    logic                                      form;
    logic                                      valid_r;
    beat_addr_t                                addr_r;
    skr_pkg::burst_beats_t                     cand_len_r;
    logic                                      last_r;

    // The burst at the cursor is cut a clock after the cursor moves, so the cut
    // and the subtraction that moves the cursor fall in different clocks. A burst
    // is formed only into an empty candidate register, so that ARREADY and the
    // stop never reach the cursor, and the candidate is taken a clock later at the
    // earliest, by which time the cut has caught up. A source forms a burst every
    // other clock at most, far more than a load or a sweep needs.
    assign left_sat = (left_r >= SWEEP_BEATS_W'(AXI_MAX_BEATS)) ? LEFT_W'(AXI_MAX_BEATS) :
        LEFT_W'(left_r);
    assign len = skr_pkg::burst_beats(beat_r, left_sat);
    assign beat_sum = {1'b0, beat_r} + (PAGE_BEAT_W + 1)'(len_r);
    assign form = len_ready_r && (left_r != '0) && !valid_r;

    always_ff @(posedge i_clk) begin
      len_r  <= len;
      ends_r <= (left_r == SWEEP_BEATS_W'(len));
    end

    always_ff @(posedge i_clk) begin
      if (!i_rst_n || i_flush) len_ready_r <= 1'b0;
      else len_ready_r <= !cur_load[s];
    end

    always_ff @(posedge i_clk) begin
      if (!i_rst_n || i_flush) begin
        left_r <= '0;
      end else if (cur_load[s]) begin
        left_r <= cur_load_beats[s];
      end else if (form) begin
        left_r <= left_r - SWEEP_BEATS_W'(len_r);
      end
    end

    always_ff @(posedge i_clk) begin
      if (cur_load[s]) begin
        {page_r, beat_r} <= cur_load_addr[s];
      end else if (form) begin
        beat_r <= beat_sum[PAGE_BEAT_W-1:0];
        if (beat_sum[PAGE_BEAT_W]) page_r <= page_r + 1'b1;
      end
    end

    always_ff @(posedge i_clk) begin
      if (!i_rst_n || i_flush) valid_r <= 1'b0;
      else if (form) valid_r <= 1'b1;
      else if (cur_take[s]) valid_r <= 1'b0;
    end

    always_ff @(posedge i_clk) begin
      if (form) begin
        addr_r <= {page_r, beat_r};
        cand_len_r <= len_r;
        last_r <= ends_r;
      end
    end

    assign cur_empty[s]  = (left_r == '0);
    assign cand_valid[s] = valid_r;
    assign cand_addr[s]  = addr_r;
    assign cand_len[s]   = cand_len_r;
    assign cand_last[s]  = last_r;

`ifndef SYNTHESIS
    a_cut_current :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        form |-> (len_r == len) && (ends_r == (left_r == SWEEP_BEATS_W'(len))))
    else $error("skr_match_rd: burst formed from a stale cut");

    a_load_when_empty :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) cur_load[s] |-> cur_empty[s])
    else $error("skr_match_rd: span loaded over the last one");
`endif
  end

  // MAP CREDITS
  // Credits count free map FIFO entries. A map burst takes all its beats at issue,
  // and every pop returns one. Both sums are formed ahead of the issue, which
  // comes late in the clock and only picks one.
  logic [CREDIT_W-1:0] credits_r;
  logic [CREDIT_W-1:0] credits_kept;
  logic [CREDIT_W-1:0] credits_spent;
  logic                m_fits;

  assign m_fits = cand_valid[SRC_MAP] && (credits_r >= CREDIT_W'(cand_len[SRC_MAP]));
  assign credits_kept = credits_r + CREDIT_W'(i_map_pop);
  assign credits_spent = credits_kept - CREDIT_W'(cand_len[SRC_MAP]);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) credits_r <= CREDIT_W'(MAP_FIFO_BEATS);
    else credits_r <= m_take ? credits_spent : credits_kept;
  end

  // ARBITER
  // Only bursts that can issue compete, and a query burst goes first, so a map burst
  // waiting for credit never holds a load back.
  logic                                           arvalid_r;
  beat_addr_t                                     araddr_r;
  logic                  [skr_pkg::AXI_LEN_W-1:0] arlen_r;
  logic                                           ar_free;
  logic                                           pick_q;
  logic                                           tag_full;
  logic                                           r_error;
  logic                                           halt;
  logic                                           error_r;
  skr_pkg::burst_beats_t                          issue_len;

  assign ar_free = !arvalid_r || i_axi_arready;
  assign halt = error_r || r_error || i_rd_stop;
  assign pick_q = cand_valid[SRC_QUERY];
  assign issue = ar_free && !tag_full && !halt && (pick_q || m_fits);
  assign q_take = issue && pick_q;
  assign m_take = issue && !pick_q;
  assign issue_len = pick_q ? cand_len[SRC_QUERY] : cand_len[SRC_MAP];

  // ADDRESS CHANNEL
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) arvalid_r <= 1'b0;
    else if (issue) arvalid_r <= 1'b1;
    else if (i_axi_arready) arvalid_r <= 1'b0;
  end

  always_ff @(posedge i_clk) begin
    if (issue) begin
      araddr_r <= pick_q ? cand_addr[SRC_QUERY] : cand_addr[SRC_MAP];
      arlen_r  <= skr_pkg::AXI_LEN_W'(issue_len - 1'b1);
    end
  end

  assign o_axi_arvalid = arvalid_r;
  assign o_axi_arid = skr_pkg::AXI_READ_ID;
  assign o_axi_araddr = {araddr_r, BEAT_LSB'(0)};
  assign o_axi_arlen = arlen_r;
  assign o_axi_arsize = skr_pkg::AXI_SIZE_16B;
  assign o_axi_arburst = skr_pkg::AXI_BURST_INCR;
  assign o_axi_arlock = 1'b0;
  assign o_axi_arcache = AXI_CACHE_MODIFIABLE;
  assign o_axi_arprot = '0;
  assign o_axi_arqos = '0;

  logic sweep_issued_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) sweep_issued_r <= 1'b0;
    else sweep_issued_r <= m_take && cand_last[SRC_MAP];
  end

  assign o_sweep_issued = sweep_issued_r;

  // TAG QUEUE
  // One entry per burst from issue to its last beat, so the queue also bounds the
  // bursts in flight.
  tag_t                   tag_in;
  tag_t                   head;
  logic [      TAG_W-1:0] head_bits;
  logic                   tag_empty;
  logic [TAG_COUNT_W-1:0] tag_count;
  logic                   tag_pop;

  always_comb begin
    tag_in.dest = pick_q ? DEST_QUERY : DEST_MAP;
    tag_in.last_beat = LAST_BEAT_W'(issue_len - 1'b1);
    tag_in.pass = pick_q ? load_pass_r.index : sweep_pass_r;
  end

  skr_fifo #(
      .DEPTH(AXI_MAX_READS),
      .WIDTH(TAG_W)
  ) u_tags (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_flush(i_flush),
      .i_push (issue),
      .i_data (tag_in),
      .o_full (tag_full),
      .i_pop  (tag_pop),
      .o_data (head_bits),
      .o_empty(tag_empty),
      .o_count(tag_count)
  );

  assign head = tag_t'(head_bits);

  // READ DATA
  // The counted beats of the head burst end it, so a beat with a bad ID still
  // counts against the burst it stands for.
  logic        [LAST_BEAT_W-1:0] head_beat_r;
  logic                          r_beat;
  logic                          drop;
  logic                          qbeat_valid_r;
  logic                          mbeat_valid_r;
  beat_t                         beat_r;
  logic                          err_read_r;
  pass_index_t                   error_pass_r;

  assign r_beat = i_axi_rvalid;
  assign r_error = r_beat && (i_axi_rresp[1] || (i_axi_rid != skr_pkg::AXI_READ_ID));
  assign tag_pop = r_beat && (head_beat_r == head.last_beat);
  assign drop = error_r || r_error || i_rd_stop;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      head_beat_r   <= '0;
      qbeat_valid_r <= 1'b0;
      mbeat_valid_r <= 1'b0;
      err_read_r    <= 1'b0;
      error_r       <= 1'b0;
      error_pass_r  <= '0;
    end else begin
      if (tag_pop) head_beat_r <= '0;
      else if (r_beat) head_beat_r <= head_beat_r + 1'b1;
      qbeat_valid_r <= r_beat && !drop && (head.dest == DEST_QUERY);
      mbeat_valid_r <= r_beat && !drop && (head.dest == DEST_MAP);
      err_read_r    <= r_error;
      if (r_error) error_r <= 1'b1;
      if (r_error && !error_r) error_pass_r <= head.pass;
    end
  end

  always_ff @(posedge i_clk) begin
    if (r_beat) beat_r <= i_axi_rdata;
  end

  // High from the first clock out of reset, as in the SIFT engine.
  assign o_axi_rready = i_rst_n;

  assign o_qbeat_valid = qbeat_valid_r;
  assign o_qbeat_data = beat_r;
  assign o_mbeat_valid = mbeat_valid_r;
  assign o_mbeat_data = beat_r;
  assign o_err_read = err_read_r;
  assign o_rd_error = error_r;
  assign o_rd_error_pass = error_pass_r;

  // IDLE
  // A burst enters the tag queue when its AR is issued, so an empty queue also
  // means that no AR is pending.
  logic                   idle_r;
  logic [TAG_COUNT_W-1:0] tag_count_nxt;

  assign tag_count_nxt = tag_count + TAG_COUNT_W'(issue) - TAG_COUNT_W'(tag_pop);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) idle_r <= 1'b1;
    else idle_r <= (tag_count_nxt == '0);
  end

  assign o_rd_idle = idle_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  logic [skr_pkg::AXI_LEN_W+$bits(beat_addr_t):0] ar_word;

  assign ar_word = {arvalid_r, araddr_r, arlen_r};

  a_ar_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_rst_n && arvalid_r && !i_axi_arready |=> $stable(
      ar_word
  ))
  else $error("skr_match_rd: AR changed before it was accepted");

  a_ar_no_4k_cross :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      arvalid_r |-> ((PAGE_BEAT_W + 1)'(araddr_r[PAGE_BEAT_W-1:0]) + (PAGE_BEAT_W + 1)'(arlen_r) <
          (PAGE_BEAT_W + 1)'(skr_pkg::PAGE_BEATS)))
  else $error("skr_match_rd: burst crosses 4 KB");

  a_ar_len :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      arvalid_r |-> arlen_r < skr_pkg::AXI_LEN_W'(AXI_MAX_BEATS))
  else $error("skr_match_rd: burst longer than 16 beats");

  a_candidate_len :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (cand_valid[SRC_QUERY] |-> cand_len[SRC_QUERY] != '0) and (cand_valid[SRC_MAP] |-> cand_len[SRC_MAP] != '0))
  else $error("skr_match_rd: empty burst");

  a_credit_cover :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      m_take |-> credits_r >= CREDIT_W'(cand_len[SRC_MAP]))
  else $error("skr_match_rd: map burst without credit");

  a_credit_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) credits_r <= CREDIT_W'(MAP_FIFO_BEATS))
  else $error("skr_match_rd: more credits than map FIFO entries");

  a_r_has_burst :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) r_beat |-> !tag_empty)
  else $error("skr_match_rd: R beat with no burst outstanding");

  a_rlast_counted :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) r_beat |-> (i_axi_rlast == tag_pop))
  else $error("skr_match_rd: RLAST off the counted last beat");

  a_no_issue_halted :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (error_r || i_rd_stop) |-> !issue)
  else $error("skr_match_rd: AR issued after an error or a stop");

  a_load_alone :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_load_start |-> (load_step_r == '0) && (segs_left_r == '0) && cur_empty[SRC_QUERY] &&
          !cand_valid[SRC_QUERY])
  else $error("skr_match_rd: load started while a load is being issued");

  a_sweep_alone :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_sweep_start |-> !cand_valid[SRC_MAP])
  else $error("skr_match_rd: sweep started while a sweep is being issued");

  a_sweep_length :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_sweep_start |-> i_job.map_count >= MAP_COUNT_W'(MIN_MAP_COUNT))
  else $error("skr_match_rd: sweep of fewer than two entries");

  a_load_length :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_load_start |-> i_load_pass.queries != '0)
  else $error("skr_match_rd: load of no queries");

  a_flush_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_flush |-> !arvalid_r && tag_empty)
  else $error("skr_match_rd: flush with a burst outstanding");

  a_ar_tagged :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) arvalid_r |-> !tag_empty)
  else $error("skr_match_rd: AR pending without its tag");

  a_one_destination :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(qbeat_valid_r && mbeat_valid_r))
  else $error("skr_match_rd: beat routed to both destinations");
`endif

endmodule
