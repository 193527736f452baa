// Matcher sequencer: load, sweep and run pass pointers, stop and error paths, flush.
module skr_match_seq
  import skr_match_pkg::*;
#(
    parameter int unsigned NUM_PE    = 64,
    parameter int unsigned NUM_SLOTS = 8
) (
    input  logic        i_clk,
    input  logic        i_rst_n,
    // Register file
    input  job_t        i_job,
    input  logic        i_job_start,
    input  logic        i_stop,
    output logic        o_job_done,
    output outcome_e    o_job_outcome,
    // Datapath control
    output logic        o_flush,
    output logic        o_load_start,
    output pass_t       o_load_pass,
    input  logic        i_load_done,
    output logic        o_sweep_start,
    output pass_index_t o_sweep_pass,
    input  logic        i_sweep_issued,
    output logic        o_run_start,
    output pass_t       o_run_pass,
    input  logic        i_run_done,
    input  logic        i_drain_taken,
    input  logic        i_cnt_pass,
    // Errors, idle flags and stops
    input  logic        i_rd_error,
    input  pass_index_t i_rd_error_pass,
    input  logic        i_wr_error,
    input  logic        i_rd_idle,
    input  logic        i_out_idle,
    output logic        o_rd_stop,
    output logic        o_map_halt,
    output logic        o_out_stop
);

  localparam int unsigned PASS_QUERIES = NUM_PE * NUM_SLOTS;
  localparam int unsigned PE_SHIFT = $clog2(NUM_PE);
  localparam int unsigned PASS_COUNT_W = PASS_INDEX_W + 1;  // up to every pass of a job
  localparam int unsigned FIRST_W = QUERY_COUNT_W + 1;  // first query, one pass past the end
  localparam int unsigned REMAIN_W = FIRST_W + 1;
  // The job ends after both idle flags have read high for this many clocks in
  // a row, which covers a request that a unit decided before it saw a stop.
  localparam int unsigned SETTLE_CLOCKS = 4;
  localparam int unsigned SETTLE_W = $clog2(SETTLE_CLOCKS + 1);

  typedef logic [PASS_COUNT_W-1:0] pass_count_t;

  logic unused_job;

  assign unused_job = ^{i_job.query_base, i_job.query_stride, i_job.map_base, i_job.map_count,
      i_job.result_base, i_job.ratio};

  typedef enum logic [2:0] {
    S_IDLE  = 3'd0,
    S_JOB   = 3'd1,
    S_STOP  = 3'd2,
    S_FLUSH = 3'd3,
    S_DONE  = 3'd4
  } state_e;

  state_e state_r;
  state_e state_nxt;
  logic   flush;

  assign flush = (state_r == S_FLUSH);

  // OUTCOME
  // The first of stop, read error and write error decides the outcome.
  logic stop_event;
  logic rd_error_event;
  logic wr_error_event;
  logic event_seen_r;
  outcome_e outcome_r;
  logic rd_error_r;
  pass_index_t error_pass_r;
  logic in_job;

  assign in_job = (state_r == S_JOB) || (state_r == S_STOP);
  assign stop_event = in_job && i_stop;
  assign rd_error_event = in_job && i_rd_error && !rd_error_r;
  assign wr_error_event = in_job && i_wr_error;

  // The outcome outlives the flush, because the register file takes it in the clock after.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) outcome_r <= OUTCOME_COMPLETE;
    else if (i_job_start) outcome_r <= OUTCOME_COMPLETE;
    else if (!event_seen_r && (stop_event || rd_error_event || wr_error_event)) begin
      if (stop_event) outcome_r <= OUTCOME_STOPPED;
      else if (wr_error_event) outcome_r <= OUTCOME_WRITE_ERROR;
      else outcome_r <= OUTCOME_READ_ERROR;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || flush) begin
      event_seen_r <= 1'b0;
      rd_error_r   <= 1'b0;
      error_pass_r <= '0;
    end else begin
      if (stop_event || rd_error_event || wr_error_event) begin
        event_seen_r <= 1'b1;
      end
      if (rd_error_event) begin
        rd_error_r   <= 1'b1;
        error_pass_r <= i_rd_error_pass;
      end
    end
  end

  // A pass at or past the failing one starts nothing more.
  logic limit_valid;
  pass_count_t limit;

  assign limit_valid = rd_error_r || i_rd_error;
  assign limit = PASS_COUNT_W'(rd_error_r ? error_pass_r : i_rd_error_pass);

  function automatic logic blocked(input pass_count_t pass, input logic valid,
                                   input pass_count_t first_blocked);
    return valid && (pass >= first_blocked);
  endfunction

  logic go;  // new loads, sweeps and runs may start

  assign go = (state_r == S_JOB) && !i_stop && !i_wr_error;

  // LOAD POINTER
  // The descriptor of the next load is computed over two registered stages
  // after each move of the pointer, and a load waits until it has settled.
  pass_count_t load_count_r;
  logic [FIRST_W-1:0] load_first_r;
  logic [REMAIN_W-1:0] load_remain_r;
  logic [1:0] load_moved_r;
  logic load_more_r;  // the pointer names a pass of the job
  pass_t load_next_r;
  logic load_busy_r;
  logic load_issue;
  logic load_settled;
  logic load_start_r;
  pass_t load_pass_r;
  logic load_finished;

  assign load_settled = (load_moved_r == '0);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || flush) begin
      load_remain_r <= '0;
      load_more_r   <= 1'b0;
      load_next_r   <= '0;
    end else begin
      logic [PASS_QUERIES_W-1:0] queries;
      load_remain_r <= REMAIN_W'(i_job.query_count) - REMAIN_W'(load_first_r);
      load_more_r   <= !load_remain_r[REMAIN_W-1] && (load_remain_r != '0);
      queries = (load_remain_r >= REMAIN_W'(PASS_QUERIES)) ? PASS_QUERIES_W'(PASS_QUERIES) :
          PASS_QUERIES_W'(load_remain_r);
      load_next_r.index <= load_count_r[PASS_INDEX_W-1:0];
      load_next_r.first_query <= load_first_r[QUERY_COUNT_W-1:0];
      load_next_r.queries <= queries;
      load_next_r.rows <= ROWS_W'((queries + PASS_QUERIES_W'(NUM_PE - 1)) >> PE_SHIFT);
      load_next_r.last <= (load_remain_r <= REMAIN_W'(PASS_QUERIES));
    end
  end

  // Load p follows the end of run p - 1.
  pass_count_t run_count_r;
  logic run_active_r;

  assign load_issue = go && load_settled && load_more_r && !load_busy_r && !run_active_r &&
      (run_count_r == load_count_r) && !blocked(
      load_count_r, limit_valid, limit
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || flush) begin
      load_count_r <= '0;
      load_first_r <= '0;
      load_moved_r <= '0;
      load_busy_r  <= 1'b0;
      load_start_r <= 1'b0;
      load_pass_r  <= '0;
    end else begin
      load_moved_r <= {load_moved_r[0], load_issue || i_job_start};
      load_start_r <= load_issue;
      if (load_issue) begin
        load_count_r <= load_count_r + 1'b1;
        load_first_r <= load_first_r + FIRST_W'(PASS_QUERIES);
        load_pass_r  <= load_next_r;
        load_busy_r  <= 1'b1;
      end else if (i_load_done && !load_start_r) begin
        // The loader clears its flag in the clock of the load start pulse.
        load_busy_r <= 1'b0;
      end
    end
  end

  assign load_finished = load_settled && !load_more_r && !load_busy_r;

  assign o_load_start  = load_start_r;
  assign o_load_pass   = load_pass_r;

  // SWEEP POINTER
  // Sweep p waits for every AR of sweep p - 1 and for the end of load p - 1,
  // so that every read of an earlier pass precedes the sweep's first AR.
  pass_count_t sweep_count_r;
  logic sweep_busy_r;
  logic sweep_issue;
  logic sweep_exists;
  logic sweep_start_r;
  pass_index_t sweep_pass_r;

  assign sweep_exists = (sweep_count_r < load_count_r) ||
      ((sweep_count_r == load_count_r) && load_settled && load_more_r && !load_busy_r);
  assign sweep_issue = go && !sweep_busy_r && sweep_exists && !blocked(
      sweep_count_r, limit_valid, limit
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || flush) begin
      sweep_count_r <= '0;
      sweep_busy_r  <= 1'b0;
      sweep_start_r <= 1'b0;
      sweep_pass_r  <= '0;
    end else begin
      sweep_start_r <= sweep_issue;
      if (sweep_issue) begin
        sweep_count_r <= sweep_count_r + 1'b1;
        sweep_pass_r  <= sweep_count_r[PASS_INDEX_W-1:0];
        sweep_busy_r  <= 1'b1;
      end else if (i_sweep_issued) begin
        sweep_busy_r <= 1'b0;
      end
    end
  end

  assign o_sweep_start = sweep_start_r;
  assign o_sweep_pass  = sweep_pass_r;

  // RUN POINTER
  // Run p starts once load p is done and every slot row of pass p - 1 is in
  // the drain chain. Load p + 1 waits for run p, so the load descriptor still
  // describes pass p.
  logic  drained_r;
  logic  run_issue;
  logic  run_start_r;
  pass_t run_pass_r;

  assign run_issue = go && !run_active_r && drained_r && !load_busy_r &&
      (run_count_r < load_count_r) && !blocked(
      run_count_r, limit_valid, limit
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || flush) begin
      run_count_r  <= '0;
      run_active_r <= 1'b0;
      drained_r    <= 1'b1;
      run_start_r  <= 1'b0;
      run_pass_r   <= '0;
    end else begin
      run_start_r <= run_issue;
      if (run_issue) begin
        run_count_r  <= run_count_r + 1'b1;
        run_active_r <= 1'b1;
        drained_r    <= 1'b0;
        run_pass_r   <= load_pass_r;
      end else begin
        if (i_run_done) run_active_r <= 1'b0;
        if (i_drain_taken) drained_r <= 1'b1;
      end
    end
  end

  assign o_run_start = run_start_r;
  assign o_run_pass  = run_pass_r;

  // WRITTEN PASSES
  pass_count_t written_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || flush) written_r <= '0;
    else if (i_cnt_pass) written_r <= written_r + 1'b1;
  end

  // IDLE SETTLING
  logic [SETTLE_W-1:0] idle_clocks_r;
  logic settled;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || (state_nxt != state_r)) idle_clocks_r <= '0;
    else if (!(i_rd_idle && i_out_idle)) idle_clocks_r <= '0;
    else if (idle_clocks_r != SETTLE_W'(SETTLE_CLOCKS)) idle_clocks_r <= idle_clocks_r + 1'b1;
  end

  assign settled = (idle_clocks_r == SETTLE_W'(SETTLE_CLOCKS));

  // JOB END
  // A complete job has every pass written. After a read error of pass k the
  // passes before k are written, and nothing of pass k or later can be.
  logic all_written;
  logic error_written;
  logic stop_path;

  assign all_written = !rd_error_r && load_finished && (written_r == load_count_r);
  assign error_written = rd_error_r && (written_r == PASS_COUNT_W'(error_pass_r));
  assign stop_path = stop_event || wr_error_event;

  always_comb begin
    state_nxt = state_r;
    case (state_r)
      S_IDLE:  if (i_job_start) state_nxt = S_JOB;
      S_JOB: begin
        if (stop_path) state_nxt = S_STOP;
        else if (settled && (all_written || error_written)) state_nxt = S_FLUSH;
      end
      S_STOP:  if (settled) state_nxt = S_FLUSH;
      S_FLUSH: state_nxt = S_DONE;
      default: state_nxt = S_IDLE;
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) state_r <= S_IDLE;
    else state_r <= state_nxt;
  end

  // STOP LEVELS
  // A read error halts the map buffer only once the failing pass has begun
  // its run, so the runs before it finish.
  logic rd_stop_r;
  logic map_halt_r;
  logic out_stop_r;
  logic halt_run;

  assign halt_run = run_active_r && blocked(run_count_r - 1'b1, limit_valid, limit);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || flush) begin
      rd_stop_r  <= 1'b0;
      map_halt_r <= 1'b0;
      out_stop_r <= 1'b0;
    end else begin
      if (stop_path) begin
        rd_stop_r  <= 1'b1;
        out_stop_r <= 1'b1;
      end
      if (stop_path || halt_run) map_halt_r <= 1'b1;
    end
  end

  assign o_rd_stop  = rd_stop_r;
  assign o_map_halt = map_halt_r;
  assign o_out_stop = out_stop_r;

  // FLUSH AND DONE
  logic flush_r;
  logic job_done_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      flush_r    <= 1'b0;
      job_done_r <= 1'b0;
    end else begin
      flush_r    <= (state_nxt == S_FLUSH);
      job_done_r <= flush;
    end
  end

  assign o_flush = flush_r;
  assign o_job_done = job_done_r;
  assign o_job_outcome = outcome_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  a_start_when_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_job_start |-> state_r == S_IDLE)
  else $error("skr_match_seq: job start while a job is under way");

  a_stop_stops_every_unit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_rst_n && stop_path && !flush |=> rd_stop_r && map_halt_r && out_stop_r)
  else $error("skr_match_seq: a stop left a unit running");

  a_flush_one_clock :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_flush |=> !o_flush)
  else $error("skr_match_seq: flush longer than one clock");

  a_flush_when_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_flush |-> i_rd_idle && i_out_idle)
  else $error("skr_match_seq: flush with a request or response outstanding");

  a_run_of_loaded_pass :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_run_start |-> (o_run_pass.index == pass_index_t'(run_count_r - 1'b1)) &&
      (o_run_pass.queries != '0))
  else $error("skr_match_seq: run started with a descriptor of another pass");

  a_load_descriptor :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_load_start |-> (o_load_pass.index == pass_index_t'(load_count_r - 1'b1)) &&
      (o_load_pass.queries != '0) && (32'(o_load_pass.queries) <= PASS_QUERIES) &&
      (32'(o_load_pass.rows) * NUM_PE >= 32'(o_load_pass.queries)) &&
      (32'(o_load_pass.rows - 1'b1) * NUM_PE < 32'(o_load_pass.queries)))
  else $error("skr_match_seq: load descriptor out of range");

  a_sweep_after_load :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_sweep_start |-> sweep_count_r <= load_count_r + 1'b1)
  else $error("skr_match_seq: sweep ahead of its pass's load");

  a_pointers_ordered :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (run_count_r <= load_count_r) && (written_r <= run_count_r))
  else $error("skr_match_seq: pass pointers out of order");

  a_no_start_after_stop :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (state_r != S_JOB) |=> !(o_load_start || o_sweep_start || o_run_start))
  else $error("skr_match_seq: pass started outside a running job");

  a_run_done_only_active :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_run_done |-> run_active_r)
  else $error("skr_match_seq: run done without a run");

  a_counts_never_wrap :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (load_issue |-> load_count_r != '1) and (sweep_issue |-> sweep_count_r != '1) and
      (run_issue |-> run_count_r != '1) and (i_cnt_pass |-> written_r != '1))
  else $error("skr_match_seq: a pass count wrapped");

  a_error_pass_issued :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      rd_error_event |-> (PASS_COUNT_W'(i_rd_error_pass) < load_count_r) ||
      (PASS_COUNT_W'(i_rd_error_pass) < sweep_count_r))
  else $error("skr_match_seq: read error of a pass with no read issued");

  a_load_done_awaited :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_load_done && !$past(
      i_load_done
  ) && !$past(
      o_flush
  ) |-> load_busy_r)
  else $error("skr_match_seq: load done without a load");

  a_drain_taken_awaited :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_drain_taken |-> !drained_r)
  else $error("skr_match_seq: drain taken without a run to drain");

  a_pass_written_awaited :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_cnt_pass |-> written_r < run_count_r)
  else $error("skr_match_seq: pass written before its run");

  a_sweep_issued_only_busy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_sweep_issued |-> sweep_busy_r)
  else $error("skr_match_seq: sweep issued without a sweep");
`endif

endmodule
