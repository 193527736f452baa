// Proof environment of skr_stage_write: free records, stops, passes and a subordinate.
module fv_stage_write
  import skr_pkg::*;
  import skr_merge_pkg::*;
#(
    parameter bit          DESC_EN = 1'b1,
    parameter int unsigned MAX_CAP = 6      // largest staging capacity in records
) (
    input logic             i_clk,
    input logic             i_rst_n,
    input addr_t            i_stage_base,
    input stage_cap_t       i_capacity,
    input logic             i_pass_start,
    input logic             i_stop,
    input logic             i_rec_valid,
    input dim_t             i_rec_row,
    input logic       [7:0] i_rec_first_row,
    input logic             i_aw_ready,
    input logic             i_w_ready,
    input logic             i_b_valid,
    input logic             i_b_error
);

  localparam int unsigned STAGE_BEATS = record_beats(DESC_EN);
  localparam int unsigned STAGE_REC_BYTES = STAGE_BEATS * BEAT_BYTES;

  // DESIGN
  // Record contents never reach the bursts' shape, so they are left at zero.
  logic                          rec_ready;
  logic                          stage;
  key_pos_t                      stage_pos;
  dim_t                          stage_row;
  logic                          segment_open;
  stage_count_t                  count;
  logic                          overflow;
  logic                          job;
  logic                          stage_full;
  logic         [          31:0] drop_stage;
  logic                          idle;
  logic                          wr_error;
  logic                          aw_valid;
  addr_t                         aw_addr;
  logic         [ AXI_LEN_W-1:0] aw_len;
  logic                          w_valid;
  logic         [AXI_DATA_W-1:0] w_data;
  logic         [AXI_STRB_W-1:0] w_strb;
  logic                          w_last;

  skr_stage_write #(
      .DESC_EN    (DESC_EN),
      .ROW_COUNT_W(8)
  ) u_writer (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_stage_base   (i_stage_base),
      .i_capacity     (i_capacity),
      .i_pass_start   (i_pass_start),
      .i_stop         (i_stop),
      .i_rec_valid    (i_rec_valid),
      .o_rec_ready    (rec_ready),
      .i_rec          ('0),
      .i_rec_row      (i_rec_row),
      .i_rec_first_row(i_rec_first_row),
      .o_stage        (stage),
      .o_stage_pos    (stage_pos),
      .o_stage_row    (stage_row),
      .o_segment_open (segment_open),
      .o_count        (count),
      .o_overflow     (overflow),
      .o_job          (job),
      .o_stage_full   (stage_full),
      .o_drop_stage   (drop_stage),
      .o_idle         (idle),
      .o_wr_error     (wr_error),
      .o_aw_valid     (aw_valid),
      .i_aw_ready     (i_aw_ready),
      .o_aw_addr      (aw_addr),
      .o_aw_len       (aw_len),
      .o_w_valid      (w_valid),
      .i_w_ready      (i_w_ready),
      .o_w_data       (w_data),
      .o_w_strb       (w_strb),
      .o_w_last       (w_last),
      .i_b_valid      (i_b_valid),
      .i_b_error      (i_b_error)
  );

  // PROPERTIES
  skr_wr_burst_props #(
      .WRITER     ("stage"),
      .STAGE_BEATS(STAGE_BEATS)
  ) u_props (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_stop      (i_stop),
      .i_base      (i_stage_base),
      .i_base_pitch('0),
      .i_capacity  (i_capacity),
      .i_pass_start(i_pass_start),
      .i_enable    (1'b0),
      .i_freeze    (1'b0),
      .i_g_valid   (1'b0),
      .i_g         ('0),
      .i_aw_valid  (aw_valid),
      .i_aw_ready  (i_aw_ready),
      .i_aw_addr   (aw_addr),
      .i_aw_len    (aw_len),
      .i_w_valid   (w_valid),
      .i_w_ready   (i_w_ready),
      .i_w_last    (w_last)
  );

  // ENVIRONMENT
  logic init;

  fv_axi_wr_env u_env (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_aw_take(aw_valid && i_aw_ready),
      .i_w_end  (w_valid && i_w_ready && w_last),
      .i_w_ready(i_w_ready),
      .i_b_valid(i_b_valid),
      .i_w_open (1'b1),
      .i_b_open (1'b1),
      .o_init   (init)
  );

  // STAGING RANGE
  // The range is checked at frame start (16-byte aligned, at least one record, inside
  // the address space) and changes only when a pass begins, which the sequencer starts
  // with the writer idle.
  addr_t                     base_prev_r;
  stage_cap_t                capacity_prev_r;
  logic       [AXI_ADDR_W:0] stage_end;

  always_ff @(posedge i_clk) begin
    base_prev_r     <= i_stage_base;
    capacity_prev_r <= i_capacity;
  end

  assign stage_end = (AXI_ADDR_W + 1)'(i_stage_base) +
      (AXI_ADDR_W + 1)'(i_capacity) * (AXI_ADDR_W + 1)'(STAGE_REC_BYTES);

  always_comb begin
    if (i_rst_n) begin
      assume (i_stage_base[3:0] == '0);
      assume ((i_capacity != '0) && (32'(i_capacity) <= MAX_CAP));
      assume (!stage_end[AXI_ADDR_W]);
      if (!i_pass_start && !init) begin
        assume (i_stage_base == base_prev_r);
        assume (i_capacity == capacity_prev_r);
      end
      if (i_pass_start) assume (idle && !i_rec_valid);
      if (i_rec_valid && rec_ready && !overflow) assume (count != '1);
    end
  end

  // INDUCTION INVARIANTS
  // The order and range proof closes by induction only with these, which tie the
  // writer's registers to the property model. They are proved along with it, and the
  // burst shape, proved by PDR in its own task, is assumed there.
  localparam int unsigned END_W = AXI_ADDR_W + 1;
  localparam int unsigned BEAT_CNT_W = $clog2(STAGE_BEATS + 1);

  typedef logic [END_W-1:0] end_t;

  logic         [4:0] staged_r;  // records staged in this pass
  end_t               rec_start;  // first byte of the newest staged record
  end_t               expected;
  end_t               first_end;
  burst_beats_t       first_beats;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_pass_start) staged_r <= '0;
    else if (stage) staged_r <= staged_r + 1'b1;
  end

  assign rec_start = end_t'(i_stage_base) + end_t'(u_writer.next_offset_r) -
      end_t'(STAGE_REC_BYTES);
  assign expected = u_props.g_stage.fresh_r ? end_t'(i_stage_base) : u_props.g_stage.next_r;
  assign first_beats = burst_beats(rec_start[11:4], BEATS_LEFT_W'(STAGE_BEATS));
  assign first_end = rec_start + end_t'(32'(first_beats) * BEAT_BYTES);

  always_comb begin
    if (i_rst_n && !init) begin
      // records and offsets
      if (!i_pass_start) assert (32'(staged_r) <= 32'(i_capacity));
      assert (32'(staged_r) <= 32'(u_writer.count_r));
      assert (32'(u_writer.next_offset_r) == 32'(staged_r) * STAGE_REC_BYTES);

      // phases of the record in flight
      if (u_writer.addr_pending_r || u_writer.split_pending_r || u_writer.aw_valid_r ||
          (u_writer.w_left_r != '0))
        assert (u_writer.holding_r && (staged_r != '0));
      if (u_writer.addr_pending_r)
        assert (!u_writer.split_pending_r && !u_writer.aw_valid_r && (u_writer.w_left_r == '0));
      if (u_writer.split_pending_r) assert (!u_writer.aw_valid_r && (u_writer.w_left_r == '0));
      if (u_writer.addr_pending_r || u_writer.split_pending_r)
        assert (32'(u_writer.rec_offset_r) + STAGE_REC_BYTES == 32'(u_writer.next_offset_r));
      if (u_writer.split_pending_r && !i_pass_start)
        assert (u_writer.rec_low_r ==
                {1'b0, i_stage_base[RECORD_OFFSET_W-1:0]} + {1'b0, u_writer.rec_offset_r});

      // bursts of the record in flight
      if ((u_writer.aw_valid_r || (u_writer.w_left_r != '0)) && !i_pass_start) begin
        assert (u_writer.rec_page_r == rec_start[AXI_ADDR_W-1:12]);
        assert (32'(u_writer.first_beats_r) == 32'(first_beats));
        assert (u_writer.two_bursts_r == (32'(first_beats) != STAGE_BEATS));
        assert (32'(u_writer.w_left_r) + 32'(u_writer.w_index_r) == STAGE_BEATS);
      end
      if (u_writer.aw_valid_r && !u_writer.aw_second_r && !i_pass_start) begin
        assert (end_t'(u_writer.aw_addr_r) == rec_start);
        assert (32'(u_writer.aw_len_r) + 1 == 32'(first_beats));
      end
      if (u_writer.aw_valid_r && u_writer.aw_second_r && !i_pass_start) begin
        assert (u_writer.two_bursts_r);
        assert (end_t'(u_writer.aw_addr_r) == first_end);
        assert (32'(u_writer.aw_len_r) + 1 + 32'(first_beats) == STAGE_BEATS);
      end

      // the order model
      if (!u_props.g_stage.stopped_r && !i_pass_start) begin
        if (u_writer.addr_pending_r || u_writer.split_pending_r ||
            (u_writer.aw_valid_r && !u_writer.aw_second_r))
          assert (expected == rec_start);
          else if (u_writer.aw_valid_r)
            assert (expected == first_end);
            else assert (expected == end_t'(i_stage_base) + end_t'(u_writer.next_offset_r));
        if (u_props.g_stage.fresh_r) assert (u_writer.next_offset_r == '0 || staged_r == 5'd1);
        if (u_writer.aw_valid_r && u_writer.aw_second_r) assert (!u_props.g_stage.fresh_r);
      end
    end
  end

endmodule
