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
    input  logic                   i_select_valid,    // candidates and keypoints of the selector
    input  logic [ROW_COUNT_W-1:0] i_select_reserve,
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

  // INPUT REGISTERS
  // Every input but the job take is registered before any arithmetic. All views are then
  // a clock old together, and work moves from earlier stages to later ones, so no item
  // drops out of view as it moves.
  row_count_t newest_r;
  row_count_t first_row_r;
  logic       ori_idle_r;
  dim_t       ori_head_y_r;
  row_count_t ori_first_row_r;
  logic       job_take_r;
  dim_t       job_y_r;
  logic       rec_take_r;
  logic       queue_valid_r;
  row_count_t queue_reserve_r;
  logic       select_valid_r;
  row_count_t select_reserve_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      ori_idle_r     <= 1'b1;
      job_take_r     <= 1'b0;
      rec_take_r     <= 1'b0;
      queue_valid_r  <= 1'b0;
      select_valid_r <= 1'b0;
    end else begin
      ori_idle_r     <= i_ori_idle;
      job_take_r     <= i_job_take;
      rec_take_r     <= i_rec_take;
      queue_valid_r  <= i_queue_valid;
      select_valid_r <= i_select_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    newest_r         <= i_newest_row;
    first_row_r      <= i_first_row;
    ori_head_y_r     <= i_ori_head_y;
    ori_first_row_r  <= i_ori_first_row;
    job_y_r          <= i_job_y;
    queue_reserve_r  <= i_queue_reserve;
    select_reserve_r <= i_select_reserve;
  end

  // JOBS IN THE RECORD UNIT
  // The record unit reads through one stripe base too, so a job of another stripe
  // waits until the unit has handed out its last record. The base of the jobs inside
  // is taken with the job itself, because the record unit reads it from the next clock.
  logic       jobs_full;
  logic       jobs_empty;
  row_count_t jobs_reserve;
  row_count_t job_first_row_r;
  logic       job_allow_r;
  logic [$clog2(JOB_DEPTH+1)-1:0] jobs_count;
  logic [$clog2(JOB_DEPTH+1)-1:0] jobs_inside;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) job_first_row_r <= '0;
    else if (i_job_take) job_first_row_r <= i_ori_first_row;
  end

  skr_fifo #(
      .DEPTH(JOB_DEPTH),
      .WIDTH(ROW_COUNT_W)
  ) u_jobs (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_flush(i_flush),
      .i_push (job_take_r),
      .i_data (reserve_of(job_first_row_r, job_y_r)),
      .o_full (jobs_full),
      .i_pop  (rec_take_r),
      .o_data (jobs_reserve),
      .o_empty(jobs_empty),
      .o_count(jobs_count)
  );

  // The allow leaves from a flop and trails the jobs by two clocks. It only matters for
  // the first job of a stripe, which the orientation unit gives many clocks after it
  // took its keypoint, and an assertion checks it against the jobs of its own clock.
  assign jobs_inside = jobs_count + $bits(jobs_count)'(job_take_r) - $bits(jobs_count)'(rec_take_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) job_allow_r <= 1'b1;
    else job_allow_r <= (jobs_inside == '0) || (job_first_row_r == ori_first_row_r);
  end

  assign o_job_allow = job_allow_r;
  assign o_job_first_row = job_first_row_r;

  // OLDEST ROW
  // Work moves through the stages in detection order, so the oldest unfinished item is
  // the one furthest along. The value is registered, which only keeps rows a clock longer.
  row_count_t top_row;
  row_count_t floor_row;
  row_count_t oldest;
  row_count_t oldest_r;

  assign top_row   = older(newest_r, first_row_r) ? first_row_r : newest_r;
  assign floor_row = newest_r - row_count_t'(KEPT_ROWS);

  always_comb begin
    if (!jobs_empty) oldest = jobs_reserve;
    else if (!ori_idle_r) oldest = reserve_of(ori_first_row_r, ori_head_y_r);
    else if (queue_valid_r) oldest = queue_reserve_r;
    else if (select_valid_r) oldest = select_reserve_r;
    else oldest = top_row - row_count_t'(IDLE_LAG);
    if (older(oldest, floor_row)) oldest = floor_row;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) oldest_r <= '0;
    else oldest_r <= oldest;
  end

  assign o_oldest_row = oldest_r;
  assign o_idle = jobs_empty && !job_take_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  logic jobs_now;

  assign jobs_now = (jobs_inside != '0);

  a_job_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
      job_take_r |-> !jobs_full || rec_take_r)
  else $error("skr_row_retain: more jobs than the record unit holds");

  a_job_allowed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
      i_job_take |-> i_job_valid && o_job_allow)
  else $error("skr_row_retain: job of another stripe taken");

  a_allow_current :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
      i_job_valid && o_job_allow |-> !jobs_now || (job_first_row_r == i_ori_first_row))
  else $error("skr_row_retain: job allowed on a stale view of the record unit");

  a_record_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush) rec_take_r |-> !jobs_empty)
  else $error("skr_row_retain: record without a job");
`endif

endmodule
