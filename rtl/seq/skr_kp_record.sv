// Header-only record formatter for the build without the descriptor.
module skr_kp_record
  import skr_pkg::*;
(
    input  logic     i_clk,
    input  logic     i_rst_n,
    input  logic     i_flush,
    input  logic     i_job_valid,
    output logic     o_job_ready,
    input  ori_job_t i_job,
    output logic     o_rec_valid,
    input  logic     i_rec_ready,
    output record_t  o_rec,
    output logic     o_idle
);

  logic     valid_r;
  logic     take;
  rec_hdr_t hdr_nxt;
  rec_hdr_t hdr_r;

  assign o_job_ready = !valid_r || i_rec_ready;
  assign take = i_job_valid && o_job_ready;

  // HEADER FIELDS
  always_comb begin
    hdr_nxt                       = '0;
    hdr_nxt.x                     = i_job.kp.x;
    hdr_nxt.y                     = i_job.kp.y;
    hdr_nxt.scale                 = i_job.kp.scale;
    hdr_nxt.angle                 = i_job.angle;
    hdr_nxt.response              = i_job.kp.response;
    hdr_nxt.octave                = i_job.kp.octave;
    hdr_nxt.level                 = i_job.kp.level;
    hdr_nxt.peak                  = i_job.peak;
    hdr_nxt.flags[FLAG_MINIMUM]   = i_job.kp.minimum;
    hdr_nxt.flags[FLAG_RELOCATED] = i_job.kp.relocated;
    hdr_nxt.flags[FLAG_NO_DESC]   = 1'b1;
  end

  // OUTPUT REGISTER
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) valid_r <= 1'b0;
    else if (o_job_ready) valid_r <= i_job_valid;
  end

  always_ff @(posedge i_clk) begin
    if (take) hdr_r <= hdr_nxt;
  end

  assign o_rec_valid = valid_r;
  assign o_rec.hdr = hdr_r;
  assign o_rec.desc = '0;
  assign o_idle = !valid_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  a_rec_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
      o_rec_valid && !i_rec_ready && !i_flush |=> o_rec_valid && $stable(
      o_rec
  ))
  else $error("skr_kp_record: record changed while stalled");

  a_level_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
      i_job_valid |-> i_job.kp.level inside {2'd1, 2'd2, 2'd3})
  else $error("skr_kp_record: keypoint level outside 1 to 3");
`endif

endmodule
