// Descriptor unit: one 144-byte record per orientation job.
module skr_desc
  import skr_pkg::*;
  import skr_arith_pkg::*;
  import skr_desc_pkg::*;
(
    input  logic        i_clk,
    input  logic        i_rst_n,
    input  logic        i_flush,
    input  dim_t        i_frame_w,    // octave size, for the checks only
    input  dim_t        i_frame_h,
    // ORIENTATION JOBS
    input  logic        i_job_valid,
    output logic        o_job_ready,
    input  ori_job_t    i_job,
    input  stored_row_t i_first_row,  // stripe base of every job inside
    // WINDOW READS
    output logic        o_win_valid,
    input  logic        i_win_ready,
    output win_req_t    o_win_req,
    input  logic        i_rsp_valid,
    input  win_rsp_t    i_rsp,
    // RECORDS
    output logic        o_rec_valid,
    input  logic        i_rec_ready,
    output record_t     o_rec,
    output logic        o_idle        // no job inside
);

  localparam int unsigned HEADER_DEPTH = 8;
  localparam int unsigned HEADER_COUNT_W = $clog2(HEADER_DEPTH + 1);

  logic setup_ready;
  logic accept;
  rec_hdr_t header;
  logic header_full;
  logic header_empty;
  rec_hdr_t header_head;
  logic [HEADER_COUNT_W-1:0] header_count;
  logic [1:0] drain_job;
  logic [2:0] drain_rows;
  logic lattice_idle;
  logic grad_idle;
  logic hist_idle;
  logic norm_idle;
  logic cell_valid;
  mag_t [LANES-1:0] cell_mag;
  angle_t [LANES-1:0] cell_angle;
  cell_tag_t cell_tag;
  logic [SPATIAL-1:0] row_free;
  logic hist_wr_valid;
  step_t hist_wr_step;
  hist_group_t hist_wr_data;
  logic desc_valid;
  desc_t desc;
  logic rec_taken;

  // HEADERS
  // A job's header waits in order beside its descriptor, from intake to record.
  assign o_job_ready = setup_ready && !header_full;
  assign accept = i_job_valid && o_job_ready;

  always_comb begin
    header                       = '0;
    header.x                     = i_job.kp.x;
    header.y                     = i_job.kp.y;
    header.scale                 = i_job.kp.scale;
    header.angle                 = i_job.angle;
    header.response              = i_job.kp.response;
    header.octave                = i_job.kp.octave;
    header.level                 = i_job.kp.level;
    header.peak                  = i_job.peak;
    header.flags[FLAG_MINIMUM]   = i_job.kp.minimum;
    header.flags[FLAG_RELOCATED] = i_job.kp.relocated;
  end

  skr_fifo #(
      .DEPTH(HEADER_DEPTH),
      .WIDTH($bits(rec_hdr_t))
  ) u_headers (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_flush(i_flush),
      .i_push (accept),
      .i_data (header),
      .o_full (header_full),
      .i_pop  (rec_taken),
      .o_data (header_head),
      .o_empty(header_empty),
      .o_count(header_count)
  );

  // LATTICE AND READS
  skr_desc_lattice u_lattice (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_flush     (i_flush),
      .i_job_valid (i_job_valid && !header_full),
      .o_job_ready (setup_ready),
      .i_x         (i_job.kp.x_fin),
      .i_y         (i_job.kp.y_fin),
      .i_offset_x  (i_job.kp.offset_x),
      .i_offset_y  (i_job.kp.offset_y),
      .i_scale     (i_job.kp.scale),
      .i_level     (i_job.kp.level),
      .i_angle     (i_job.angle),
      .i_first_row (i_first_row),
      .o_win_valid (o_win_valid),
      .i_win_ready (i_win_ready),
      .o_win_req   (o_win_req),
      .i_drain_job (drain_job),
      .i_drain_rows(drain_rows),
      .i_row_free  (row_free),
      .o_idle      (lattice_idle)
  );

  // GRADIENTS
  skr_desc_grad u_grad (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_flush    (i_flush),
      .i_rsp_valid(i_rsp_valid),
      .i_rsp      (i_rsp),
      .o_valid    (cell_valid),
      .o_mag      (cell_mag),
      .o_angle    (cell_angle),
      .o_tag      (cell_tag),
      .o_idle     (grad_idle)
  );

  // HISTOGRAM
  skr_desc_hist u_hist (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_flush     (i_flush),
      .i_valid     (cell_valid),
      .i_mag       (cell_mag),
      .i_angle     (cell_angle),
      .i_tag       (cell_tag),
      .i_row_free  (row_free),
      .o_wr_valid  (hist_wr_valid),
      .o_wr_step   (hist_wr_step),
      .o_wr_data   (hist_wr_data),
      .o_drain_job (drain_job),
      .o_drain_rows(drain_rows),
      .o_idle      (hist_idle)
  );

  // NORMALIZATION
  skr_desc_norm u_norm (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_flush     (i_flush),
      .i_wr_valid  (hist_wr_valid),
      .i_wr_step   (hist_wr_step),
      .i_wr_data   (hist_wr_data),
      .o_row_free  (row_free),
      .o_desc_valid(desc_valid),
      .i_desc_ready(i_rec_ready),
      .o_desc      (desc),
      .o_idle      (norm_idle)
  );

  // RECORD
  assign o_rec_valid = desc_valid;
  assign o_rec.hdr = header_head;
  assign o_rec.desc = desc;
  assign rec_taken = desc_valid && i_rec_ready;
  assign o_idle = header_empty && lattice_idle && grad_idle && hist_idle && norm_idle;

  // ASSERTIONS
`ifndef SYNTHESIS
  a_job_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
      i_job_valid && !o_job_ready && i_rst_n && !i_flush |=> i_job_valid && $stable(
      i_job
  ))
  else $error("skr_desc: job changed before it was taken");

  a_job_inside :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
      accept |-> i_job.kp.x_fin < i_frame_w && i_job.kp.y_fin < i_frame_h)
  else $error("skr_desc: keypoint outside the octave");

  a_record_header :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush) o_rec_valid |-> !header_empty)
  else $error("skr_desc: descriptor without a header");

  a_record_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
      o_rec_valid && !i_rec_ready && i_rst_n && !i_flush |=> o_rec_valid && $stable(
      o_rec
  ))
  else $error("skr_desc: record changed before it was taken");

  a_response_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush) i_rsp_valid |-> !header_empty)
  else $error("skr_desc: response without a job");

  a_header_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
      header_count <= HEADER_COUNT_W'(HEADER_DEPTH))
  else $error("skr_desc: header count out of range");
`endif

endmodule
