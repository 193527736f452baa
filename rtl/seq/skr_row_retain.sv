// Oldest row the keypoint path can still read, and the stripe base of the record unit's jobs.
module skr_row_retain
  import skr_pkg::*;
#(
    parameter int unsigned ROW_COUNT_W = 16,  // stored-row counter of the window memory
    parameter int unsigned JOB_DEPTH   = 8,   // jobs the record unit holds
    parameter int unsigned REACH       = 34,
    parameter int unsigned IDLE_LAG    = 48,  // rows kept behind the newest with nothing pending
    parameter int unsigned WIN_ROWS    = 80
) (
    input  logic                   i_clk,
    input  logic                   i_rst_n,
    input  logic                   i_flush,
    input  logic [ROW_COUNT_W-1:0] i_newest_row,
    input  logic [ROW_COUNT_W-1:0] i_first_row,
    // ORIENTATION UNIT
    input  logic                   i_ori_idle,
    input  dim_t                   i_ori_head_y,      // detected row of the oldest keypoint inside
    input  logic [ROW_COUNT_W-1:0] i_ori_first_row,
    // RECORD UNIT
    input  logic                   i_job_valid,
    output logic                   o_job_allow,
    input  logic                   i_job_take,
    input  dim_t                   i_job_y,
    input  logic                   i_rec_take,
    output logic [ROW_COUNT_W-1:0] o_job_first_row,
    // EARLIER STAGES
    input  logic                   i_queue_valid,
    input  logic [ROW_COUNT_W-1:0] i_queue_reserve,
    input  logic                   i_select_valid,
    input  logic [ROW_COUNT_W-1:0] i_select_reserve,
    input  logic                   i_cand_valid,
    input  logic [ROW_COUNT_W-1:0] i_cand_reserve,
    output logic [ROW_COUNT_W-1:0] o_oldest_row,
    output logic                   o_idle
);

  typedef logic [ROW_COUNT_W-1:0] row_count_t;

  // Row newest - 79 is the lowest one stored, and the next pair overwrites it first.
  localparam int unsigned KEPT_ROWS = WIN_ROWS - 1;

  function automatic row_count_t reserve_of(input row_count_t first_row, input dim_t y);
    return first_row + ((y > dim_t'(REACH)) ? row_count_t'(y) - row_count_t'(REACH) : '0);
  endfunction

  function automatic logic older(input row_count_t a, input row_count_t b);
    row_count_t gap;
    gap = a - b;
    return gap[ROW_COUNT_W-1];
  endfunction

  // JOBS IN THE RECORD UNIT
  // The record unit reads through one stripe base too, so a job of another stripe
  // waits until the unit has handed out its last record.
  logic       jobs_full;
  logic       jobs_empty;
  row_count_t jobs_reserve;
  row_count_t job_first_row_r;

  assign o_job_allow = jobs_empty || (job_first_row_r == i_ori_first_row);

  /* verilator lint_off PINCONNECTEMPTY */
  skr_fifo #(
      .DEPTH(JOB_DEPTH),
      .WIDTH(ROW_COUNT_W)
  ) u_jobs (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_flush(i_flush),
      .i_push (i_job_take),
      .i_data (reserve_of(i_ori_first_row, i_job_y)),
      .o_full (jobs_full),
      .i_pop  (i_rec_take),
      .o_data (jobs_reserve),
      .o_empty(jobs_empty),
      .o_count()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) job_first_row_r <= '0;
    else if (i_job_take) job_first_row_r <= i_ori_first_row;
  end

  assign o_job_first_row = job_first_row_r;

  // OLDEST ROW
  // Work moves through the stages in detection order, so the oldest unfinished item is
  // the one furthest along. The value is registered, which only keeps rows a clock longer.
  row_count_t top_row;
  row_count_t floor_row;
  row_count_t oldest;
  row_count_t oldest_r;

  assign top_row   = older(i_newest_row, i_first_row) ? i_first_row : i_newest_row;
  assign floor_row = i_newest_row - row_count_t'(KEPT_ROWS);

  always_comb begin
    if (!jobs_empty) oldest = jobs_reserve;
    else if (!i_ori_idle) oldest = reserve_of(i_ori_first_row, i_ori_head_y);
    else if (i_queue_valid) oldest = i_queue_reserve;
    else if (i_select_valid) oldest = i_select_reserve;
    else if (i_cand_valid) oldest = i_cand_reserve;
    else oldest = top_row - row_count_t'(IDLE_LAG);
    if (older(oldest, floor_row)) oldest = floor_row;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) oldest_r <= '0;
    else oldest_r <= oldest;
  end

  assign o_oldest_row = oldest_r;
  assign o_idle = jobs_empty;

  // ASSERTIONS
`ifndef SYNTHESIS
  a_job_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
      i_job_take |-> !jobs_full || i_rec_take)
  else $error("skr_row_retain: more jobs than the record unit holds");

  a_job_allowed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
      i_job_take |-> i_job_valid && o_job_allow)
  else $error("skr_row_retain: job of another stripe taken");

  a_record_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush) i_rec_take |-> !jobs_empty)
  else $error("skr_row_retain: record without a job");
`endif

endmodule
