// Record merge: staging of each pass's records, and their copy to the ring in row order.
module skr_merge
  import skr_pkg::*;
  import skr_merge_pkg::*;
#(
    parameter bit          DESC_EN     = 1'b1,
    parameter int unsigned ROW_COUNT_W = 16
) (
    input  logic                      i_clk,
    input  logic                      i_rst_n,
    input  addr_t                     i_stage_base,
    input  logic    [           15:0] i_stage_size,
    // phases
    input  logic                      i_pass_start,
    input  logic                      i_merge_start,
    output logic                      o_merge_busy,
    input  logic                      i_stop,
    input  logic                      i_stop_rewind,
    output logic                      o_idle,
    // records from the keypoint path
    input  logic                      i_rec_valid,
    output logic                      o_rec_ready,
    input  record_t                   i_rec,
    input  dim_t                      i_rec_row,
    input  logic    [ROW_COUNT_W-1:0] i_rec_first_row,
    // ring slots and records to the ring writer
    output logic                      o_slot_req,
    input  logic                      i_slot_grant,
    output logic                      o_copy_valid,
    input  logic                      i_copy_take,
    output logic                      o_beat_valid,
    input  logic                      i_beat_ready,
    output logic    [ AXI_DATA_W-1:0] o_beat_data,
    // staging writes
    output logic                      o_aw_valid,
    input  logic                      i_aw_ready,
    output addr_t                     o_aw_addr,
    output logic    [  AXI_LEN_W-1:0] o_aw_len,
    output logic                      o_w_valid,
    input  logic                      i_w_ready,
    output logic    [ AXI_DATA_W-1:0] o_w_data,
    output logic    [ AXI_STRB_W-1:0] o_w_strb,
    output logic                      o_w_last,
    input  logic                      i_b_valid,
    input  logic                      i_b_error,
    output logic                      o_wr_error,
    // staging reads
    output logic                      o_ar_valid,
    input  logic                      i_ar_ready,
    output addr_t                     o_ar_addr,
    output logic    [  AXI_LEN_W-1:0] o_ar_len,
    input  logic                      i_r_valid,
    input  logic    [   AXI_ID_W-1:0] i_r_id,
    input  logic    [ AXI_DATA_W-1:0] i_r_data,
    input  logic    [            1:0] i_r_resp,
    input  logic                      i_r_last,
    output logic                      o_rd_error,
    // counter events
    output logic                      o_record_job,
    output logic    [           31:0] o_drop_stage,
    output logic                      o_stage_full,
    output logic    [           31:0] o_drop_error_count,
    output logic                      o_drop_error_valid
);

  // CAPACITY
  stage_cap_t capacity_r;

  always_ff @(posedge i_clk) begin
    capacity_r <= (32'(i_stage_size) > STAGE_MAX_RECORDS) ? stage_cap_t'(STAGE_MAX_RECORDS) :
        stage_cap_t'(i_stage_size);
  end

  // STAGING WRITER
  logic         stage;
  key_pos_t     stage_pos;
  dim_t         stage_row;
  logic         segment_open;
  stage_count_t count;
  logic         overflow;
  logic         stage_idle;

  skr_stage_write #(
      .DESC_EN    (DESC_EN),
      .ROW_COUNT_W(ROW_COUNT_W)
  ) u_stage (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_stage_base   (i_stage_base),
      .i_capacity     (capacity_r),
      .i_pass_start   (i_pass_start),
      .i_stop         (i_stop),
      .i_rec_valid    (i_rec_valid),
      .o_rec_ready    (o_rec_ready),
      .i_rec          (i_rec),
      .i_rec_row      (i_rec_row),
      .i_rec_first_row(i_rec_first_row),
      .o_stage        (stage),
      .o_stage_pos    (stage_pos),
      .o_stage_row    (stage_row),
      .o_segment_open (segment_open),
      .o_count        (count),
      .o_overflow     (overflow),
      .o_job          (o_record_job),
      .o_stage_full   (o_stage_full),
      .o_drop_stage   (o_drop_stage),
      .o_idle         (stage_idle),
      .o_wr_error     (o_wr_error),
      .o_aw_valid     (o_aw_valid),
      .i_aw_ready     (i_aw_ready),
      .o_aw_addr      (o_aw_addr),
      .o_aw_len       (o_aw_len),
      .o_w_valid      (o_w_valid),
      .i_w_ready      (i_w_ready),
      .o_w_data       (o_w_data),
      .o_w_strb       (o_w_strb),
      .o_w_last       (o_w_last),
      .i_b_valid      (i_b_valid),
      .i_b_error      (i_b_error)
  );

  // SEGMENT HEADS
  logic                            pick;
  segment_t                        pick_segment;
  logic                            picked;
  stage_index_t                    picked_index;
  merge_key_t   [MAX_SEGMENTS-1:0] heads;
  logic                            fresh;

  skr_merge_heads u_heads (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_pass_start  (i_pass_start),
      .i_merge_start (i_merge_start),
      .i_stage       (stage),
      .i_stage_pos   (stage_pos),
      .i_stage_row   (stage_row),
      .i_segment_open(segment_open),
      .i_pick        (pick),
      .i_pick_segment(pick_segment),
      .o_picked      (picked),
      .o_picked_index(picked_index),
      .o_heads       (heads),
      .o_fresh       (fresh)
  );

  // MIN TREE
  logic tree_ok;
  logic tree_valid;
  dim_t tree_row;

  skr_merge_tree u_tree (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_heads  (heads),
      .i_fresh  (fresh),
      .i_flush  (pick || i_merge_start),
      .o_ok     (tree_ok),
      .o_valid  (tree_valid),
      .o_segment(pick_segment),
      .o_row    (tree_row)
  );

  // PICK
  // The slot is asked for in the clock after the pick, from the heads' own register,
  // and the grant comes back a clock later. A stop in the request clock refuses the
  // slot, so the pick is counted only without one, and a full ring drops the record.
  // The segment moves on in both cases.
  logic         active_r;
  logic         read_room;
  logic         picks_done;
  logic         read_empty;
  stage_count_t picked_count_r;

  assign pick = active_r && tree_ok && tree_valid && !overflow && read_room && !i_stop;
  assign picks_done = tree_ok && (!tree_valid || overflow);
  assign o_slot_req = picked;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      active_r <= 1'b0;
    end else begin
      if (i_merge_start) active_r <= 1'b1;
      else if (i_stop || (picks_done && read_empty)) active_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_pass_start) picked_count_r <= '0;
    else if (picked && !i_stop) picked_count_r <= picked_count_r + 1'b1;
  end

  assign o_merge_busy = active_r;

  // STAGING READS
  logic read_idle;

  skr_merge_read #(
      .DESC_EN(DESC_EN)
  ) u_read (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_start     (i_merge_start || i_stop_rewind),
      .i_stop      (i_stop),
      .i_stage_base(i_stage_base),
      .i_push      (i_slot_grant),
      .i_push_index(picked_index),
      .o_room      (read_room),
      .o_ar_valid  (o_ar_valid),
      .i_ar_ready  (i_ar_ready),
      .o_ar_addr   (o_ar_addr),
      .o_ar_len    (o_ar_len),
      .i_r_valid   (i_r_valid),
      .i_r_id      (i_r_id),
      .i_r_data    (i_r_data),
      .i_r_resp    (i_r_resp),
      .i_r_last    (i_r_last),
      .o_rd_error  (o_rd_error),
      .o_copy_valid(o_copy_valid),
      .i_copy_take (i_copy_take),
      .o_beat_valid(o_beat_valid),
      .i_beat_ready(i_beat_ready),
      .o_beat_data (o_beat_data),
      .o_idle      (read_idle),
      .o_empty     (read_empty)
  );

  assign o_idle = stage_idle && read_idle;

  // STOP COUNT
  // Records of the pass that were never picked, those that came after the stop
  // among them, are lost to the stop unless the pass overflowed, which has counted
  // them already.
  logic        drop_error_valid_r;
  logic [31:0] drop_error_count_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) drop_error_valid_r <= 1'b0;
    else drop_error_valid_r <= i_stop_rewind;
  end

  always_ff @(posedge i_clk) begin
    if (i_stop_rewind) drop_error_count_r <= overflow ? '0 : 32'(count - picked_count_r);
  end

  assign o_drop_error_valid = drop_error_valid_r;
  assign o_drop_error_count = drop_error_count_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  dim_t last_row_r;

  always_ff @(posedge i_clk) begin
    if (i_merge_start) last_row_r <= '0;
    else if (pick) last_row_r <= tree_row;
  end

  a_rows_in_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) pick |-> tree_row >= last_row_r)
  else $error("skr_merge: picked row below the last one");

  a_no_merge_of_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) pick |-> !overflow)
  else $error("skr_merge: record of an overflowed pass picked");

  a_picks_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) pick |-> picked_count_r < count)
  else $error("skr_merge: more picks than staged records");

  a_stage_outside_merge :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) stage |-> !active_r)
  else $error("skr_merge: record staged during the merge phase");

  a_rewind_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_stop_rewind |-> !active_r && o_idle)
  else $error("skr_merge: rewind with the merge still running");
`endif

endmodule
