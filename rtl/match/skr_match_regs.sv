// APB4 register file of the matcher with staged job settings, start checks, status and counters.
module skr_match_regs
  import skr_match_pkg::*;
#(
    parameter int unsigned NUM_PE    = 64,
    parameter int unsigned NUM_SLOTS = 8
) (
    input  logic                      i_clk,
    input  logic                      i_rst_n,
    // APB4
    input  logic                      i_psel,
    input  logic                      i_penable,
    input  logic                      i_pwrite,
    input  logic     [APB_ADDR_W-1:0] i_paddr,
    input  logic     [          31:0] i_pwdata,
    input  logic     [           3:0] i_pstrb,
    input  logic     [           2:0] i_pprot,
    output logic     [          31:0] o_prdata,
    output logic                      o_pready,
    output logic                      o_pslverr,
    output logic                      o_irq,
    // Sequencer
    output job_t                      o_job,
    output logic                      o_job_start,
    output logic                      o_stop,
    input  logic                      i_job_done,
    input  outcome_e                  i_job_outcome,
    // Errors and counter events
    input  logic                      i_err_read,
    input  logic                      i_err_write,
    input  logic     [           4:0] i_cnt_results,
    input  logic     [           4:0] i_cnt_passed,
    input  logic                      i_cnt_pass,
    input  logic                      i_cnt_run,
    input  logic                      i_cnt_beat
);

  localparam int unsigned WORD_LSB = 2;
  localparam int unsigned COUNT_W = 32;
  localparam int unsigned INC_W = 5;  // a write burst's results
  localparam int unsigned COUNTER_SEL_W = 6;
  localparam int unsigned INDEX_W = 5;
  localparam int unsigned ADDR_HI_W = AXI_ADDR_W - 32;
  localparam int unsigned CFG_CODE_W = $bits(cfg_code_e);
  localparam int unsigned OUTCOME_W = $bits(outcome_e);

  // Counter slots in register order
  localparam int unsigned CNT_RESULTS = 0;
  localparam int unsigned CNT_PASSED = 1;
  localparam int unsigned CNT_PASSES = 2;
  localparam int unsigned CNT_BUSY_CLOCKS = 3;
  localparam int unsigned CNT_RUN_CLOCKS = 4;
  localparam int unsigned CNT_ARRAY_BEATS = 5;

  function automatic logic [31:0] merge_bytes(
      input logic [31:0] old_value, input logic [31:0] new_value, input logic [3:0] strobe);
    logic [31:0] merged;
    for (int lane = 0; lane < 4; lane++) begin
      merged[lane*8+:8] = strobe[lane] ? new_value[lane*8+:8] : old_value[lane*8+:8];
    end
    return merged;
  endfunction

  // ACCESS DECODE
  logic access;
  logic wr_access;
  logic rd_access;
  logic [APB_ADDR_W-1:0] word_addr;
  logic [INDEX_W-1:0] low_index;
  logic in_low;
  logic in_counter;
  logic [COUNTER_SEL_W-1:0] counter_sel;
  logic mapped;
  logic unused_apb;

  assign access = i_psel && i_penable;
  assign wr_access = access && i_pwrite;
  assign rd_access = access && !i_pwrite;
  assign word_addr = {i_paddr[APB_ADDR_W-1:WORD_LSB], WORD_LSB'(0)};
  assign unused_apb = ^{i_pprot, i_paddr[WORD_LSB-1:0]};

  // Every register below offset 0x080 differs from the others in address
  // bits 6:2 alone, so those bits index the decode and the read mux, and the
  // upper bits only gate them.
  assign low_index = i_paddr[WORD_LSB+:INDEX_W];
  assign in_low = (i_paddr[APB_ADDR_W-1:WORD_LSB+INDEX_W] == '0);

  assign counter_sel = i_paddr[WORD_LSB+:COUNTER_SEL_W];
  assign in_counter = (i_paddr[APB_ADDR_W-1:8] == REG_CNT_RESULTS[APB_ADDR_W-1:8]) &&
      (32'(counter_sel) < NUM_COUNTERS);

  always_comb begin
    mapped = in_counter;
    if (in_low) begin
      case (low_index)
        REG_ID[WORD_LSB+:INDEX_W], REG_BUILD[WORD_LSB+:INDEX_W], REG_CTRL[WORD_LSB+:INDEX_W],
        REG_STATUS[WORD_LSB+:INDEX_W], REG_INT_ENABLE[WORD_LSB+:INDEX_W],
        REG_INT_STATUS[WORD_LSB+:INDEX_W], REG_ERR_INFO[WORD_LSB+:INDEX_W],
        REG_Q_BASE_LO[WORD_LSB+:INDEX_W], REG_Q_BASE_HI[WORD_LSB+:INDEX_W],
        REG_Q_STRIDE[WORD_LSB+:INDEX_W], REG_Q_COUNT[WORD_LSB+:INDEX_W],
        REG_M_BASE_LO[WORD_LSB+:INDEX_W], REG_M_BASE_HI[WORD_LSB+:INDEX_W],
        REG_M_COUNT[WORD_LSB+:INDEX_W], REG_R_BASE_LO[WORD_LSB+:INDEX_W],
        REG_R_BASE_HI[WORD_LSB+:INDEX_W], REG_RATIO[WORD_LSB+:INDEX_W]:
        mapped = 1'b1;
        default: mapped = 1'b0;
      endcase
    end
  end

  // PREADY follows the reset input, so an access in the first clock after reset completes at once.
  assign o_pready  = i_rst_n;
  assign o_pslverr = access && !mapped;

  // STAGED SETTINGS
  // APB leaves a clock between two access phases, so a staged write lands
  // before the check can take the copy after a START.
  job_t staged_r;
  logic [31:0] staged_old;
  logic [31:0] staged_new;
  logic staged_write;

  assign staged_write = wr_access && in_low && (low_index inside {
      REG_Q_BASE_LO[WORD_LSB+:INDEX_W], REG_Q_BASE_HI[WORD_LSB+:INDEX_W],
      REG_Q_STRIDE[WORD_LSB+:INDEX_W], REG_Q_COUNT[WORD_LSB+:INDEX_W],
      REG_M_BASE_LO[WORD_LSB+:INDEX_W], REG_M_BASE_HI[WORD_LSB+:INDEX_W],
      REG_M_COUNT[WORD_LSB+:INDEX_W], REG_R_BASE_LO[WORD_LSB+:INDEX_W],
      REG_R_BASE_HI[WORD_LSB+:INDEX_W], REG_RATIO[WORD_LSB+:INDEX_W]});

  always_comb begin
    case (low_index)
      REG_Q_BASE_LO[WORD_LSB+:INDEX_W]: staged_old = staged_r.query_base[31:0];
      REG_Q_BASE_HI[WORD_LSB+:INDEX_W]: staged_old = 32'(staged_r.query_base[AXI_ADDR_W-1:32]);
      REG_Q_STRIDE[WORD_LSB+:INDEX_W]: staged_old = 32'(staged_r.query_stride);
      REG_Q_COUNT[WORD_LSB+:INDEX_W]: staged_old = 32'(staged_r.query_count);
      REG_M_BASE_LO[WORD_LSB+:INDEX_W]: staged_old = staged_r.map_base[31:0];
      REG_M_BASE_HI[WORD_LSB+:INDEX_W]: staged_old = 32'(staged_r.map_base[AXI_ADDR_W-1:32]);
      REG_M_COUNT[WORD_LSB+:INDEX_W]: staged_old = 32'(staged_r.map_count);
      REG_R_BASE_LO[WORD_LSB+:INDEX_W]: staged_old = staged_r.result_base[31:0];
      REG_R_BASE_HI[WORD_LSB+:INDEX_W]: staged_old = 32'(staged_r.result_base[AXI_ADDR_W-1:32]);
      REG_RATIO[WORD_LSB+:INDEX_W]: staged_old = 32'(staged_r.ratio);
      default: staged_old = '0;
    endcase
  end

  assign staged_new = merge_bytes(staged_old, i_pwdata, i_pstrb);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      staged_r <= '0;
    end else if (staged_write) begin
      case (low_index)
        REG_Q_BASE_LO[WORD_LSB+:INDEX_W]: staged_r.query_base[31:0] <= staged_new;
        REG_Q_BASE_HI[WORD_LSB+:INDEX_W]:
        staged_r.query_base[AXI_ADDR_W-1:32] <= staged_new[ADDR_HI_W-1:0];
        REG_Q_STRIDE[WORD_LSB+:INDEX_W]: staged_r.query_stride <= staged_new[STRIDE_W-1:0];
        REG_Q_COUNT[WORD_LSB+:INDEX_W]: staged_r.query_count <= staged_new[QUERY_COUNT_W-1:0];
        REG_M_BASE_LO[WORD_LSB+:INDEX_W]: staged_r.map_base[31:0] <= staged_new;
        REG_M_BASE_HI[WORD_LSB+:INDEX_W]:
        staged_r.map_base[AXI_ADDR_W-1:32] <= staged_new[ADDR_HI_W-1:0];
        REG_M_COUNT[WORD_LSB+:INDEX_W]: staged_r.map_count <= staged_new[MAP_COUNT_W-1:0];
        REG_R_BASE_LO[WORD_LSB+:INDEX_W]: staged_r.result_base[31:0] <= staged_new;
        REG_R_BASE_HI[WORD_LSB+:INDEX_W]:
        staged_r.result_base[AXI_ADDR_W-1:32] <= staged_new[ADDR_HI_W-1:0];
        REG_RATIO[WORD_LSB+:INDEX_W]: staged_r.ratio <= staged_new[RATIO_W-1:0];
        default: ;
      endcase
    end
  end

  // CONTROL
  // A write with START and STOP acts as a stop alone, and a stop while idle is ignored.
  logic ctrl_write;
  logic start_request;
  logic stop_request;
  logic start_take;
  logic start_busy;

  assign ctrl_write = wr_access && (word_addr == REG_CTRL) && i_pstrb[0];
  assign start_request = ctrl_write && i_pwdata[CTRL_START] && !i_pwdata[CTRL_STOP];
  assign stop_request = ctrl_write && i_pwdata[CTRL_STOP];

  // JOB STATE
  // BUSY covers the check and the job. A stop during the check is kept until
  // the check decides, and a stop in the deciding clock counts as well. A
  // stop that reaches the sequencer after it has committed to the end of a
  // complete job still makes the outcome a stop, since it came while BUSY
  // read 1. Only a stop in the clock the job ends is ignored.
  logic checking_r;
  logic running_r;
  logic stop_pending_r;
  logic busy;
  logic check_done;
  cfg_code_e check_code;
  job_t check_job;
  logic check_pass;
  logic check_stopped;
  logic accept;
  logic refuse;
  logic job_start_r;
  logic stop_r;
  logic stop_sent_r;
  logic job_stop;
  logic job_end;

  assign busy = checking_r || running_r;
  assign start_take = start_request && !busy;
  assign start_busy = start_request && busy;

  assign check_pass = check_done && (check_code == CFG_OK);
  assign check_stopped = check_pass && (stop_pending_r || stop_request);
  assign accept = check_pass && !check_stopped;
  assign refuse = check_done && (check_code != CFG_OK);
  assign job_end = (running_r && i_job_done) || check_stopped;
  assign job_stop = stop_request && running_r && !i_job_done;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      checking_r     <= 1'b0;
      running_r      <= 1'b0;
      stop_pending_r <= 1'b0;
      job_start_r    <= 1'b0;
      stop_r         <= 1'b0;
      stop_sent_r    <= 1'b0;
    end else begin
      job_start_r <= accept;
      stop_r      <= job_stop;
      if (accept) stop_sent_r <= 1'b0;
      else if (job_stop) stop_sent_r <= 1'b1;
      if (start_take) checking_r <= 1'b1;
      else if (check_done) checking_r <= 1'b0;
      if (accept) running_r <= 1'b1;
      else if (i_job_done) running_r <= 1'b0;
      if (check_done) stop_pending_r <= 1'b0;
      else if (stop_request && checking_r) stop_pending_r <= 1'b1;
    end
  end

  skr_match_check u_check (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_start(start_take),
      .i_job  (staged_r),
      .o_done (check_done),
      .o_code (check_code),
      .o_job  (check_job)
  );

  // WORKING COPY
  job_t job_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) job_r <= '0;
    else if (accept) job_r <= check_job;
  end

  assign o_job = job_r;
  assign o_job_start = job_start_r;
  assign o_stop = stop_r;

  // STATUS
  logic done_r;
  outcome_e outcome_r;
  cfg_code_e cfg_code_r;
  outcome_e end_outcome;

  always_comb begin
    end_outcome = i_job_outcome;
    if (check_stopped || (stop_sent_r && (i_job_outcome == OUTCOME_COMPLETE))) begin
      end_outcome = OUTCOME_STOPPED;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      done_r     <= 1'b0;
      outcome_r  <= OUTCOME_COMPLETE;
      cfg_code_r <= CFG_OK;
    end else begin
      if (job_end) begin
        done_r    <= 1'b1;
        outcome_r <= end_outcome;
      end else if (accept) begin
        done_r <= 1'b0;
      end
      if (refuse) cfg_code_r <= check_code;
    end
  end

  // ERRORS AND INTERRUPT
  // A source that sets a bit wins over a clear in the same clock.
  logic [NUM_ERR-1:0] err_r;
  logic [NUM_ERR-1:0] err_set;
  logic [NUM_ERR-1:0] err_clear;
  logic [NUM_INT-1:0] int_enable_r;
  logic [NUM_INT-1:0] int_status_r;
  logic [NUM_INT-1:0] int_set;
  logic [NUM_INT-1:0] int_clear;
  logic end_in_error;

  assign end_in_error = job_end && (end_outcome inside {OUTCOME_READ_ERROR, OUTCOME_WRITE_ERROR});

  always_comb begin
    err_set = '0;
    err_set[ERR_CFG] = refuse;
    err_set[ERR_AXI_READ] = i_err_read && busy;
    err_set[ERR_AXI_WRITE] = i_err_write && busy;
    err_set[ERR_START_BUSY] = start_busy;
    int_set = '0;
    int_set[INT_DONE] = job_end;
    int_set[INT_ERROR] = refuse || end_in_error;
  end

  assign err_clear = (wr_access && (word_addr == REG_ERR_INFO) && i_pstrb[0]) ?
      i_pwdata[NUM_ERR-1:0] : '0;
  assign int_clear = (wr_access && (word_addr == REG_INT_STATUS) && i_pstrb[0]) ?
      i_pwdata[NUM_INT-1:0] : '0;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      err_r        <= '0;
      int_status_r <= '0;
      int_enable_r <= '0;
    end else begin
      err_r        <= (err_r & ~err_clear) | err_set;
      int_status_r <= (int_status_r & ~int_clear) | int_set;
      if (wr_access && (word_addr == REG_INT_ENABLE) && i_pstrb[0]) begin
        int_enable_r <= i_pwdata[NUM_INT-1:0];
      end
    end
  end

  assign o_irq = |(int_status_r & int_enable_r);

  // COUNTERS
  // Events of the other units are registered before the add. Their last one
  // comes several clocks before the job ends, while the busy clocks come
  // from a flop of this file and are added at once, so every counter is
  // final from the first clock after the end.
  logic [NUM_COUNTERS-1:0][INC_W-1:0] count_inc_r;
  logic [NUM_COUNTERS-1:0][INC_W-1:0] count_inc;
  logic [NUM_COUNTERS-1:0][INC_W-1:0] count_add;

  always_comb begin
    count_inc = '0;
    count_inc[CNT_RESULTS] = INC_W'(i_cnt_results);
    count_inc[CNT_PASSED] = INC_W'(i_cnt_passed);
    count_inc[CNT_PASSES] = INC_W'(i_cnt_pass);
    count_inc[CNT_RUN_CLOCKS] = INC_W'(i_cnt_run);
    count_inc[CNT_ARRAY_BEATS] = INC_W'(i_cnt_beat);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) count_inc_r <= '0;
    else count_inc_r <= count_inc;
  end

  always_comb begin
    count_add = count_inc_r;
    count_add[CNT_BUSY_CLOCKS] = INC_W'(running_r);
  end

  // Each counter adds in two halves. The high half keeps its successor in a
  // register of its own, so a carry out of the low half only picks it, and
  // no add spans all 32 bits. The add of a clock that accepts a start
  // carries nothing of the last job, because that job ended before the START
  // access.
  localparam int unsigned HALF_W = COUNT_W / 2;

  logic [NUM_COUNTERS-1:0][COUNT_W-1:0] count_r;
  logic count_clear;

  assign count_clear = accept || check_stopped;

  for (genvar index = 0; index < NUM_COUNTERS; index++) begin : g_counter
    logic [HALF_W-1:0] low_r;
    logic [HALF_W-1:0] high_r;
    logic [HALF_W-1:0] high_next_r;  // high_r + 1
    logic [  HALF_W:0] low_sum;

    assign low_sum = {1'b0, low_r} + (HALF_W + 1)'(count_add[index]);

    always_ff @(posedge i_clk) begin
      if (!i_rst_n || count_clear) begin
        low_r       <= '0;
        high_r      <= '0;
        high_next_r <= HALF_W'(1);
      end else begin
        low_r <= low_sum[HALF_W-1:0];
        if (low_sum[HALF_W]) begin
          high_r      <= high_next_r;
          high_next_r <= high_next_r + 1'b1;
        end
      end
    end

    assign count_r[index] = {high_r, low_r};

`ifndef SYNTHESIS
    a_successor :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) high_next_r == high_r + 1'b1)
    else $error("skr_match_regs: counter %0d lost its high successor", index);
`endif
  end

  // READ DATA
  logic [31:0] rdata;
  logic [31:0] status;
  logic [31:0] build;

  always_comb begin
    status = '0;
    status[STATUS_BUSY] = busy;
    status[STATUS_DONE] = done_r;
    status[STATUS_OUTCOME_LSB+:OUTCOME_W] = outcome_r;
    status[STATUS_CFG_CODE_LSB+:CFG_CODE_W] = cfg_code_r;
  end

  always_comb begin
    build = '0;
    build[BUILD_VERSION_LSB+:8] = VERSION;
    build[BUILD_PE_LSB+:8] = 8'(NUM_PE);
    build[BUILD_SLOTS_LSB+:8] = 8'(NUM_SLOTS);
  end

  logic [31:0] low_rdata;
  logic [31:0] counter_rdata;

  always_comb begin
    low_rdata = '0;
    case (low_index)
      REG_ID[WORD_LSB+:INDEX_W]: low_rdata = ID_VALUE;
      REG_BUILD[WORD_LSB+:INDEX_W]: low_rdata = build;
      REG_STATUS[WORD_LSB+:INDEX_W]: low_rdata = status;
      REG_INT_ENABLE[WORD_LSB+:INDEX_W]: low_rdata = 32'(int_enable_r);
      REG_INT_STATUS[WORD_LSB+:INDEX_W]: low_rdata = 32'(int_status_r);
      REG_ERR_INFO[WORD_LSB+:INDEX_W]: low_rdata = 32'(err_r);
      default: low_rdata = staged_old;
    endcase
  end

  always_comb begin
    counter_rdata = '0;
    for (int index = 0; index < NUM_COUNTERS; index++) begin
      if (32'(counter_sel) == index) counter_rdata = count_r[index];
    end
  end

  assign rdata = in_low ? low_rdata : (in_counter ? counter_rdata : '0);

  assign o_prdata = rd_access ? rdata : '0;

  // ASSERTIONS
`ifndef SYNTHESIS
  a_apb_gap :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) access |=> !access)
  else $error("skr_match_regs: two APB access phases in a row");

  a_check_in_time :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_rst_n && start_take |-> ##[1:CHECK_CLOCKS_MAX - 1] check_done)
  else $error("skr_match_regs: start check later than the specification's limit");

  a_check_only_when_checking :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) check_done |-> checking_r)
  else $error("skr_match_regs: check result without a start");

  a_states_exclusive :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(checking_r && running_r))
  else $error("skr_match_regs: checking and running at once");

  a_done_only_running :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_job_done |-> running_r)
  else $error("skr_match_regs: job done without a running job");

  a_job_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_rst_n && running_r && !accept |=> $stable(
      job_r
  ))
  else $error("skr_match_regs: working copy changed during a job");

  a_events_in_job :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_cnt_results != '0) || (i_cnt_passed != '0) || i_cnt_pass || i_cnt_run || i_cnt_beat ||
      i_err_read || i_err_write |-> running_r)
  else $error("skr_match_regs: counter or error event outside a job");

  a_irq_level :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_irq == |(int_status_r & int_enable_r))
  else $error("skr_match_regs: interrupt does not follow the enabled status");
`endif

endmodule
