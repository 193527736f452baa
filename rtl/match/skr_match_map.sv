// Map FIFO, entry double buffer and the broadcast of every map beat to the PE array.
module skr_match_map
  import skr_match_pkg::*;
(
    input  logic   i_clk,
    input  logic   i_rst_n,
    input  job_t   i_job,
    input  logic   i_flush,
    // Read engine
    input  logic   i_mbeat_valid,
    input  beat_t  i_mbeat_data,
    output logic   o_map_pop,
    // Sequencer
    input  logic   i_run_start,
    input  pass_t  i_run_pass,
    input  logic   i_map_halt,
    output logic   o_run_done,
    // PE array
    output bcast_t o_bcast,
    // Counters
    output logic   o_cnt_run,
    output logic   o_cnt_beat
);

  localparam int unsigned NUM_BUFFERS = 2;
  localparam int unsigned FIFO_COUNT_W = $clog2(MAP_FIFO_BEATS + 1);
  localparam int unsigned FILL_W = $clog2(DESC_BEATS + 1);
  localparam logic [FILL_W-1:0] FILL_FULL = FILL_W'(DESC_BEATS);
  localparam logic [BEAT_INDEX_W-1:0] LAST_BEAT = BEAT_INDEX_W'(DESC_BEATS - 1);

  logic unused_settings;

  assign unused_settings = ^{i_job.query_base, i_job.query_stride, i_job.query_count,
                             i_job.map_base, i_job.result_base, i_job.ratio, i_run_pass.index,
                             i_run_pass.first_query, i_run_pass.last};

  // MAP FIFO
  logic                     fifo_full;
  logic                     fifo_empty;
  logic  [FIFO_COUNT_W-1:0] fifo_count;
  beat_t                    fifo_head;
  logic                     pop;

  skr_fifo #(
      .DEPTH(MAP_FIFO_BEATS),
      .WIDTH(AXI_DATA_W)
  ) u_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_flush(i_flush),
      .i_push (i_mbeat_valid),
      .i_data (i_mbeat_data),
      .o_full (fifo_full),
      .i_pop  (pop),
      .o_data (fifo_head),
      .o_empty(fifo_empty),
      .o_count(fifo_count)
  );

  // RUN SETTINGS
  logic                              run_active_r;  // run start to the issue of its last beat
  logic                              halted_r;
  logic                              halt;
  logic         [        ROWS_W-1:0] rows_r;
  logic         [PASS_QUERIES_W-1:0] queries_r;
  entry_index_t                      last_entry_r;

  assign halt = i_map_halt || halted_r;

  always_ff @(posedge i_clk) begin
    if (i_run_start) begin
      rows_r       <= i_run_pass.rows;
      queries_r    <= i_run_pass.queries;
      last_entry_r <= i_job.map_count - 1'b1;
    end
  end

  // ENTRY FILL
  // One buffer takes the next entry from the FIFO head while the other is broadcast.
  // An entry whose eighth beat arrives in the clock that the other buffer issues its
  // last beat swaps at once, so at one slot row an entry leaves every 8 clocks.
  beat_t entry_buf_r[NUM_BUFFERS][DESC_BEATS];
  logic fill_sel_r;  // buffer being filled
  logic [FILL_W-1:0] fill_count_r;
  logic [FILL_W-1:0] fill_count_nxt;
  logic fill_more_r;  // entries of the run left to fill
  entry_index_t fill_entry_r;
  logic fill_full;
  logic swap;

  // BROADCAST SCHEDULE
  logic bcast_busy_r;  // the other buffer holds an entry to broadcast
  entry_index_t bcast_entry_r;
  logic bcast_first_r;
  logic bcast_last_r;  // entry N - 1
  logic [SLOT_W-1:0] slot_r;
  logic [BEAT_INDEX_W-1:0] beat_r;
  logic issue;
  logic last_slot;
  logic entry_done;

  // The pop steers the RAM halves of the FIFO, so its condition is decided a clock
  // ahead and only the FIFO's own empty flag joins it. A pop in the clock that a halt
  // arrives is harmless, since nothing is broadcast after it.
  logic pop_allowed_r;
  logic fill_more_nxt;

  assign pop = pop_allowed_r && !fifo_empty;
  assign fill_full = pop ? (fill_count_r == FILL_FULL - 1'b1) : (fill_count_r == FILL_FULL);

  assign issue = bcast_busy_r && !halt;
  assign last_slot = ({1'b0, slot_r} == rows_r - 1'b1);
  assign entry_done = issue && last_slot && (beat_r == LAST_BEAT);
  assign swap = fill_full && (!bcast_busy_r || entry_done);

  always_comb begin
    fill_count_nxt = fill_count_r + FILL_W'(pop);
    if (swap) fill_count_nxt = '0;
  end

  always_comb begin
    fill_more_nxt = fill_more_r;
    if (swap && (fill_entry_r == last_entry_r)) fill_more_nxt = 1'b0;
    if (i_run_start) fill_more_nxt = 1'b1;
  end

  always_ff @(posedge i_clk) begin
    if (pop) entry_buf_r[fill_sel_r][BEAT_INDEX_W'(fill_count_r)] <= fifo_head;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      run_active_r  <= 1'b0;
      halted_r      <= 1'b0;
      fill_sel_r    <= 1'b0;
      fill_count_r  <= '0;
      fill_more_r   <= 1'b0;
      pop_allowed_r <= 1'b0;
      fill_entry_r  <= '0;
      bcast_busy_r  <= 1'b0;
      slot_r        <= '0;
      beat_r        <= '0;
    end else begin
      if (i_map_halt) halted_r <= 1'b1;
      fill_count_r  <= fill_count_nxt;
      fill_more_r   <= fill_more_nxt;
      pop_allowed_r <= fill_more_nxt && (fill_count_nxt != FILL_FULL) && !halt;

      if (i_run_start) begin
        run_active_r <= 1'b1;
        fill_entry_r <= '0;
      end else begin
        if (bcast_last_r && entry_done) run_active_r <= 1'b0;
        if (swap) fill_entry_r <= fill_entry_r + 1'b1;
      end

      if (swap) begin
        fill_sel_r   <= !fill_sel_r;
        bcast_busy_r <= 1'b1;
        slot_r       <= '0;
        beat_r       <= '0;
      end else if (issue) begin
        beat_r <= beat_r + 1'b1;
        if (beat_r == LAST_BEAT) slot_r <= last_slot ? '0 : slot_r + 1'b1;
        if (entry_done) bcast_busy_r <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (swap) begin
      bcast_entry_r <= fill_entry_r;
      bcast_first_r <= (fill_entry_r == '0);
      bcast_last_r  <= (fill_entry_r == last_entry_r);
    end
  end

  // BROADCAST ROOT
  bcast_t bcast_nxt;
  bcast_t bcast_r;

  always_comb begin
    bcast_nxt.valid   = issue;
    bcast_nxt.data    = entry_buf_r[!fill_sel_r][beat_r];
    bcast_nxt.entry   = bcast_entry_r;
    bcast_nxt.slot    = slot_r;
    bcast_nxt.beat    = beat_r;
    bcast_nxt.first   = bcast_first_r;
    bcast_nxt.last    = bcast_last_r && last_slot && (beat_r == LAST_BEAT);
    bcast_nxt.rows    = rows_r;
    bcast_nxt.queries = queries_r;
  end

  always_ff @(posedge i_clk) begin
    bcast_r <= bcast_nxt;
    if (!i_rst_n || i_flush) bcast_r.valid <= 1'b0;
  end

  assign o_bcast = bcast_r;

  // EVENTS
  // The run phase counts from the clock of the run's first beat on the broadcast to
  // the clock of its last, and the events go out in step with the broadcast.
  logic map_pop_r;
  logic run_done_r;
  logic cnt_run_r;
  logic cnt_beat_r;
  logic run_started_r;  // the run's first beat has been issued

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      map_pop_r <= 1'b0;
      run_done_r <= 1'b0;
      cnt_run_r <= 1'b0;
      cnt_beat_r <= 1'b0;
      run_started_r <= 1'b0;
    end else begin
      map_pop_r  <= pop;
      run_done_r <= bcast_r.valid && bcast_r.last;
      cnt_run_r  <= issue || (run_started_r && run_active_r && !halt);
      cnt_beat_r <= issue;
      if (i_run_start) run_started_r <= 1'b0;
      else if (issue) run_started_r <= 1'b1;
    end
  end

  assign o_map_pop  = map_pop_r;
  assign o_run_done = run_done_r;
  assign o_cnt_run  = cnt_run_r;
  assign o_cnt_beat = cnt_beat_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  logic [FIFO_COUNT_W-1:0] unused_fifo_count;
  logic [            23:0] run_pops_r;
  logic [            26:0] run_beats_r;

  assign unused_fifo_count = fifo_count;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush || i_run_start) begin
      run_pops_r  <= '0;
      run_beats_r <= '0;
    end else begin
      run_pops_r  <= run_pops_r + 24'(pop);
      run_beats_r <= run_beats_r + 27'(issue);
    end
  end

  a_push_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_mbeat_valid |-> !fifo_full)
  else $error("skr_match_map: map beat without room in the FIFO");

  a_run_start_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_run_start |-> !run_active_r && !bcast_busy_r && (fill_count_r == '0))
  else $error("skr_match_map: run started while the last one was still going");

  a_run_rows :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_run_start |-> (i_run_pass.rows != '0) && (i_run_pass.rows <= ROWS_W'(MAX_SLOTS)) &&
      (i_job.map_count >= MAP_COUNT_W'(MIN_MAP_COUNT)))
  else $error("skr_match_map: run of an empty pass or a map below two entries");

  a_run_pops :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
      o_run_done |-> (run_pops_r == 24'(i_job.map_count) * 24'(DESC_BEATS)) &&
      (run_beats_r == 27'(i_job.map_count) * 27'(DESC_BEATS) * 27'(rows_r)))
  else $error("skr_match_map: run popped or broadcast the wrong number of beats");

  a_pop_in_run :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      pop |-> (run_pops_r < 24'(i_job.map_count) * 24'(DESC_BEATS)))
  else $error("skr_match_map: popped a beat of the next pass");

  a_halt_silent :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) halted_r |-> !bcast_r.valid)
  else $error("skr_match_map: broadcast after a halt");

  a_run_done_pulse :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_run_done |=> !o_run_done)
  else $error("skr_match_map: run done held for two clocks");
`endif

endmodule
