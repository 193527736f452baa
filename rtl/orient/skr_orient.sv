// Orientation unit: one job per histogram peak of every keypoint, in ascending bin order.
module skr_orient
  import skr_pkg::*;
  import skr_arith_pkg::grad_t;
  import skr_arith_pkg::mag_t;
  import skr_arith_pkg::angle_t;
  import skr_orient_pkg::*;
(
    input  logic        i_clk,
    input  logic        i_rst_n,
    input  logic        i_flush,
    input  dim_t        i_frame_w,       // octave size, static while keypoints are inside
    input  dim_t        i_frame_h,
    input  logic        i_kp_valid,
    output logic        o_kp_ready,
    input  keypoint_t   i_kp,
    input  stored_row_t i_first_row,     // stripe base of every keypoint inside
    output logic        o_win_valid,
    input  logic        i_win_ready,
    output win_req_t    o_win_req,
    input  logic        i_rsp_valid,
    input  win_rsp_t    i_rsp,
    output logic        o_job_valid,
    input  logic        i_job_ready,
    output ori_job_t    o_job,
    output logic        o_drop_no_peak,  // pulse for a keypoint without a peak
    output logic        o_idle           // no keypoint inside
);

  localparam int unsigned KP_W = $bits(keypoint_t);
  localparam int unsigned ENTRY_W = $bits(job_entry_t);
  localparam int unsigned TAG_W = $bits(cell_tag_t);
  localparam int unsigned KP_COUNT_W = $clog2(KP_DEPTH + 1);

  // KEYPOINT QUEUE
  // Every keypoint waits here from its acceptance until its last job or its drop leaves.
  logic                       kp_accept;
  logic                       kp_full;
  logic                       kp_empty;
  logic                       kp_pop;
  keypoint_t                  kp_head;
  logic      [KP_COUNT_W-1:0] kp_count;

  assign kp_accept = i_kp_valid && o_kp_ready;

  skr_fifo #(
      .DEPTH(KP_DEPTH),
      .WIDTH(KP_W)
  ) u_kp_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_flush(i_flush),
      .i_push (kp_accept),
      .i_data (i_kp),
      .o_full (kp_full),
      .i_pop  (kp_pop),
      .o_data (kp_head),
      .o_empty(kp_empty),
      .o_count(kp_count)
  );

  // KEYPOINTS AHEAD OF THE HISTOGRAMS
  // A keypoint starts only while at most one other keypoint is between its first read
  // and the release of its smoothed histogram. The merged and smoothed histograms then
  // always have room, so the responses never wait.
  logic       start;
  logic       release_hist;
  logic [1:0] ahead_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) ahead_r <= '0;
    else ahead_r <= ahead_r + 2'(start) - 2'(release_hist);
  end

  // READS
  skr_orient_issue u_issue (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_flush    (i_flush),
      .i_kp_valid (i_kp_valid),
      .o_kp_ready (o_kp_ready),
      .i_kp       (i_kp),
      .i_first_row(i_first_row),
      .i_accept_ok(!kp_full),
      .i_start_ok (ahead_r - 2'(release_hist) <= 2'd1),
      .o_start    (start),
      .o_win_valid(o_win_valid),
      .i_win_ready(i_win_ready),
      .o_win_req  (o_win_req)
  );

  // GRADIENTS
  logic                      grad_valid;
  grad_t     [ORI_LANES-1:0] grad_du;
  grad_t     [ORI_LANES-1:0] grad_dv;
  cell_tag_t                 grad_tag;

  skr_orient_grad u_grad (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_flush    (i_flush),
      .i_rsp_valid(i_rsp_valid),
      .i_rsp      (i_rsp),
      .o_valid    (grad_valid),
      .o_du       (grad_du),
      .o_dv       (grad_dv),
      .o_tag      (grad_tag)
  );

  // CORDIC
  logic                   polar_valid;
  mag_t   [ORI_LANES-1:0] polar_mag;
  angle_t [ORI_LANES-1:0] polar_angle;
  logic   [    TAG_W-1:0] polar_tag;

  skr_cordic_vector #(
      .LANES(ORI_LANES),
      .TAG_W(TAG_W)
  ) u_cordic (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_flush(i_flush),
      .i_valid(grad_valid),
      .i_du   (grad_du),
      .i_dv   (grad_dv),
      .i_tag  (grad_tag),
      .o_valid(polar_valid),
      .o_mag  (polar_mag),
      .o_angle(polar_angle),
      .o_tag  (polar_tag)
  );

  // HISTOGRAMS
  logic  hist_valid;
  hist_t hist;
  logic  hist_take;

  skr_orient_vote u_vote (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_flush     (i_flush),
      .i_valid     (polar_valid),
      .i_mag       (polar_mag),
      .i_angle     (polar_angle),
      .i_tag       (cell_tag_t'(polar_tag)),
      .o_hist_valid(hist_valid),
      .o_hist      (hist),
      .i_hist_take (hist_take)
  );

  // PEAKS
  logic       entry_push;
  job_entry_t entry_in;
  logic       entry_pop;

  skr_orient_peak u_peak (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_flush     (i_flush),
      .i_hist_valid(hist_valid),
      .i_hist      (hist),
      .o_hist_take (hist_take),
      .o_release   (release_hist),
      .o_push      (entry_push),
      .o_entry     (entry_in),
      .i_pop       (entry_pop)
  );

  // JOB QUEUE
  logic       job_full;
  logic       job_empty;
  job_entry_t job_head;

  // The credit count of the peak search stands in for the occupancy.
  /* verilator lint_off PINCONNECTEMPTY */
  skr_fifo #(
      .DEPTH(JOB_DEPTH),
      .WIDTH(ENTRY_W)
  ) u_job_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_flush(i_flush),
      .i_push (entry_push),
      .i_data (entry_in),
      .o_full (job_full),
      .i_pop  (entry_pop),
      .o_data (job_head),
      .o_empty(job_empty),
      .o_count()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // OUTPUT
  assign o_job_valid    = !job_empty && !job_head.drop;
  assign o_drop_no_peak = !job_empty && job_head.drop;
  assign entry_pop      = o_drop_no_peak || (o_job_valid && i_job_ready);
  assign kp_pop         = entry_pop && (job_head.drop || job_head.last);
  assign o_job.kp       = kp_head;
  assign o_job.angle    = job_head.angle;
  assign o_job.peak     = job_head.peak;
  assign o_idle         = kp_empty && (ahead_r == '0);

  // ASSERTIONS
`ifndef SYNTHESIS
  a_job_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
      o_job_valid && !i_job_ready && i_rst_n && !i_flush |=> o_job_valid && $stable(
      o_job
  ))
  else $error("skr_orient: job changed before it was taken");

  a_job_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
      entry_push |-> !job_full || entry_pop)
  else $error("skr_orient: job queue overflow");

  a_job_has_keypoint :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush) !job_empty |-> !kp_empty)
  else $error("skr_orient: job without its keypoint");

  a_ahead_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush) ahead_r <= 2'd2)
  else $error("skr_orient: more than two keypoints ahead of the peak search");

  a_keypoints_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
      kp_count >= KP_COUNT_W'(ahead_r))
  else $error("skr_orient: a keypoint in the histograms left the queue");

  a_inside_frame :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
      kp_accept |-> i_kp.x_fin < i_frame_w && i_kp.y_fin < i_frame_h)
  else $error("skr_orient: keypoint outside the octave");

  a_kp_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush) i_kp_valid |-> !$isunknown(
      i_kp
  ))
  else $error("skr_orient: unknown keypoint");

  a_kp_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
      i_kp_valid && !o_kp_ready && i_rst_n && !i_flush |=> i_kp_valid && $stable(
      i_kp
  ))
  else $error("skr_orient: keypoint withdrawn before it was taken");
`endif

endmodule
