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
  logic     skid_valid_r;
  logic     take;
  logic     out_free;
  rec_hdr_t hdr_nxt;
  rec_hdr_t hdr_r;
  rec_hdr_t skid_hdr_r;

  assign o_job_ready = !skid_valid_r;
  assign take = i_job_valid && o_job_ready;
  assign out_free = !valid_r || i_rec_ready;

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

  // OUTPUT AND SKID REGISTERS
  // The job ready comes from the skid flag alone, so a job taken while the record
  // stalls waits in the skid register.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      valid_r      <= 1'b0;
      skid_valid_r <= 1'b0;
    end else if (out_free) begin
      valid_r      <= skid_valid_r || take;
      skid_valid_r <= 1'b0;
    end else if (take) begin
      skid_valid_r <= 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (out_free && (skid_valid_r || take)) hdr_r <= skid_valid_r ? skid_hdr_r : hdr_nxt;
    if (take && !out_free) skid_hdr_r <= hdr_nxt;
  end

  assign o_rec_valid = valid_r;
  assign o_rec.hdr = hdr_r;
  assign o_rec.desc = '0;
  assign o_idle = !valid_r && !skid_valid_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  a_rec_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
      o_rec_valid && !i_rec_ready && i_rst_n && !i_flush |=> o_rec_valid && $stable(
      o_rec
  ))
  else $error("skr_kp_record: record changed while stalled");

  a_level_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
      i_job_valid |-> i_job.kp.level inside {2'd1, 2'd2, 2'd3})
  else $error("skr_kp_record: keypoint level outside 1 to 3");
`endif

endmodule
