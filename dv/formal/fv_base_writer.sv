// Proof environment of skr_base_writer: a free scale stream, stops and a subordinate.
module fv_base_writer
  import skr_pkg::*;
#(
    parameter int unsigned BEAT_DEPTH = 16,
    parameter int unsigned ROW_DEPTH  = 2
) (
    input logic         i_clk,
    input logic         i_rst_n,
    input addr_t        i_base_addr,
    input logic  [23:0] i_base_pitch,
    input logic         i_stop,
    input logic         i_freeze,
    input logic         i_g_valid,
    input logic         i_sos,
    input row_t         i_row,
    input col_t         i_col,
    input dim_t         i_x0,
    input dim_t         i_xe,
    input logic         i_aw_ready,
    input logic         i_w_ready,
    input logic         i_b_valid,
    input logic         i_b_error
);

  // DESIGN
  // Pixel values never reach the bursts' shape, so they are left at zero.
  gauss_pair_t                  g;
  logic                         freeze_req;
  logic                         idle;
  logic                         wr_error;
  logic                         aw_valid;
  addr_t                        aw_addr;
  logic        [ AXI_LEN_W-1:0] aw_len;
  logic                         w_valid;
  logic        [AXI_DATA_W-1:0] w_data;
  logic        [AXI_STRB_W-1:0] w_strb;
  logic                         w_last;

  always_comb begin
    g     = '0;
    g.sos = i_sos;
    g.row = i_row;
    g.col = i_col;
    g.x0  = i_x0;
    g.xe  = i_xe;
  end

  skr_base_writer #(
      .BEAT_DEPTH(BEAT_DEPTH),
      .ROW_DEPTH (ROW_DEPTH)
  ) u_writer (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_enable    (1'b1),
      .i_base_addr (i_base_addr),
      .i_base_pitch(i_base_pitch),
      .i_stop      (i_stop),
      .i_freeze    (i_freeze),
      .i_g_valid   (i_g_valid),
      .i_g         (g),
      .o_freeze_req(freeze_req),
      .o_idle      (idle),
      .o_wr_error  (wr_error),
      .o_aw_valid  (aw_valid),
      .i_aw_ready  (i_aw_ready),
      .o_aw_addr   (aw_addr),
      .o_aw_len    (aw_len),
      .o_w_valid   (w_valid),
      .i_w_ready   (i_w_ready),
      .o_w_data    (w_data),
      .o_w_strb    (w_strb),
      .o_w_last    (w_last),
      .i_b_valid   (i_b_valid),
      .i_b_error   (i_b_error)
  );

  // PROPERTIES
  skr_wr_burst_props #(
      .WRITER  ("base"),
      .SEGMENTS(ROW_DEPTH + 2)
  ) u_props (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_stop      (i_stop),
      .i_base      (i_base_addr),
      .i_base_pitch(i_base_pitch),
      .i_capacity  ('0),
      .i_pass_start(1'b0),
      .i_enable    (1'b1),
      .i_freeze    (i_freeze),
      .i_g_valid   (i_g_valid),
      .i_g         (g),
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

  // BASE BUFFER
  // The buffer is fixed for the proof, 16-byte aligned, and far enough below the top of
  // the address space for 2,048 rows.
  addr_t        base_prev_r;
  logic  [23:0] pitch_prev_r;

  always_ff @(posedge i_clk) begin
    base_prev_r  <= i_base_addr;
    pitch_prev_r <= i_base_pitch;
  end

  always_comb begin
    assume ((i_base_addr[3:0] == '0) && !i_base_addr[AXI_ADDR_W-1]);
    assume (i_base_pitch[3:0] == '0);
    if (!init) assume ((i_base_addr == base_prev_r) && (i_base_pitch == pitch_prev_r));
  end

  // STREAM
  // A stripe opens with a preroll row, keeps its interior columns, and announces rows
  // in increasing order. Within that the stream is free, because beats and row starts
  // reach the bursts only through their own buffers.
  row_t first_row_r;  // last announced row of the stripe
  logic first_seen_r;
  logic stripe_seen_r;  // a stripe has begun since reset

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) stripe_seen_r <= 1'b0;
    else if (u_props.g_base.stripe_first) stripe_seen_r <= 1'b1;
    if (u_props.g_base.stripe_first) first_seen_r <= 1'b0;
    else if (u_props.g_base.row_first) begin
      first_seen_r <= 1'b1;
      first_row_r  <= u_props.g_base.sample_row_r;
    end
  end

  always_comb begin
    if (i_rst_n && i_g_valid) begin
      assume ((i_x0[3:0] == '0) && (i_xe > i_x0) && (32'(i_xe) - 32'(i_x0) <= MAX_STRIPE_W));
      if (i_sos)
        assume (i_row[ROW_W-1]);
        else assume ((i_x0 == u_props.g_base.sample_x0_r) && (i_xe == u_props.g_base.sample_xe_r));
    end
    if (i_rst_n && u_props.g_base.row_first) assume (stripe_seen_r);
    if (i_rst_n && u_props.g_base.row_first && first_seen_r)
      assume (u_props.g_base.sample_row_r > first_row_r);
  end

  // RULES OF USE
  // The freeze keeps both buffers from overflowing, and row starts come after the row
  // address sum has settled (the writer's own assertions in simulation), which the 15
  // preroll rows ahead of row 0 leave ample time for. After a stop the next sample
  // begins a stripe, with the writer idle.
  logic [2*AXI_ADDR_W+1:0] row_sum_word_r;

  always_ff @(posedge i_clk) begin
    row_sum_word_r <= {u_writer.x0_add_r, u_writer.row_addr_r, u_writer.step_r};
  end

  always_comb begin
    if (i_rst_n && !init) begin
      if (u_writer.beat_push) assume (!u_writer.beat_full);
      if (u_writer.row_push) begin
        assume (!u_writer.row_full);
        assume ({u_writer.x0_add_r, u_writer.row_addr_r, u_writer.step_r} == row_sum_word_r);
        assume (u_writer.x0_add_r == '0);
      end
      if (u_props.g_base.stopped_r && u_props.g_base.take)
        assume (u_props.g_base.stripe_first && idle);
    end
  end

  // INDUCTION INVARIANTS
  // The order proof closes by induction only with these, which tie the writer's row
  // buffer, burst registers and row address sum to the property model. They are proved
  // along with it, and the burst shape, proved by PDR in its own task, is assumed there.
  localparam int unsigned END_W = AXI_ADDR_W + 1;
  localparam int unsigned SEG_BEATS_W = 6;
  localparam int unsigned SEGMENTS = ROW_DEPTH + 2;
  localparam int unsigned ROW_W_BITS = AXI_ADDR_W + SEG_BEATS_W;

  typedef logic [END_W-1:0] end_t;
  typedef logic [SEG_BEATS_W-1:0] seg_beats_t;

  function automatic end_t beat_addr(input end_t start, input seg_beats_t beats);
    return start + end_t'(beats) * end_t'(BEAT_BYTES);
  endfunction

  dim_t stripe_x0_r;
  logic [6:0] stripe_rows_r;  // rows announced in the stripe
  seg_beats_t pending;  // beats of the burst on AW
  seg_beats_t issued;  // beats of the head segment given to bursts
  logic head_issued;  // the head segment has every burst out
  logic [1:0] ahead;  // model segments ahead of the row buffer's head
  logic [ROW_W_BITS-1:0] row_entry[ROW_DEPTH];
  logic [$clog2(SEGMENTS+1)-1:0] model_count;
  end_t active_start;
  seg_beats_t active_beats;
  seg_beats_t active_done;

  always_ff @(posedge i_clk) begin
    if (u_props.g_base.stripe_first) begin
      stripe_x0_r   <= u_props.g_base.sample_x0_r;
      stripe_rows_r <= '0;
    end else if (u_props.g_base.row_first) begin
      stripe_rows_r <= stripe_rows_r + 1'b1;
    end
  end

  // Stripes of the proof have at most 64 rows, so the row starts stay small.
  always_comb begin
    if (i_rst_n && u_props.g_base.row_first) assume (stripe_rows_r < 7'd32);
  end

  assign pending = aw_valid ? seg_beats_t'(aw_len) + 1'b1 : '0;
  assign issued = u_props.g_base.done_r + pending;
  assign head_issued = (u_props.g_base.count_r != '0) && (issued == u_props.g_base.seg_beats_r[0]);
  assign model_count = u_props.g_base.count_r;

  always_comb begin
    for (int k = 0; k < ROW_DEPTH; k++)
    row_entry[k] = u_writer.u_rows.g_flops.mem[(int'(u_writer.u_rows.g_flops.rd_ptr_r) + k) % ROW_DEPTH];
    // Segments the writer has taken off its row buffer: the head once every burst of
    // it is out, and the row it is splitting into bursts.
    ahead = 2'(head_issued) + 2'(u_writer.row_active_r);
    active_start = head_issued ? u_props.g_base.seg_start_r[1] : u_props.g_base.seg_start_r[0];
    active_beats = head_issued ? u_props.g_base.seg_beats_r[1] : u_props.g_base.seg_beats_r[0];
    active_done = head_issued ? '0 : issued;
  end

  always_comb begin
    if (i_rst_n && !init) begin
      // model and stripe
      assert (u_props.g_base.count_r <= SEGMENTS);
      if (u_props.g_base.stopped_r)
        assert ((u_props.g_base.count_r == '0) && (u_props.g_base.done_r == '0));
      if (u_props.g_base.count_r == '0) assert (u_props.g_base.done_r == '0);
      if (stripe_seen_r) begin
        assert (u_props.g_base.row_start_r >= end_t'(i_base_addr));
        assert (u_props.g_base.row_start_r[3:0] == '0);
        assert (u_props.g_base.row_start_r - end_t'(i_base_addr) < {end_t'(stripe_rows_r) + 1'b1, 24'h0});
        assert (stripe_rows_r <= 7'd32);
        assert ((stripe_x0_r[3:0] == '0) && (32'(stripe_x0_r) < 4096));
      end
      if (stripe_seen_r && !(u_props.g_base.sample_sos_r && u_props.g_base.sample_valid_r) &&
          !u_props.g_base.stopped_r && !i_stop) begin
        assert (u_writer.seg_beats_r == u_props.g_base.new_beats);
        assert (u_props.g_base.sample_x0_r == stripe_x0_r);
      end

      // row buffer pointers
      assert (u_writer.u_rows.count_r <= ROW_DEPTH);
      assert (int'(u_writer.u_rows.g_flops.wr_ptr_r) ==
              (int'(u_writer.u_rows.g_flops.rd_ptr_r) + int'(u_writer.u_rows.count_r)) % ROW_DEPTH);

      for (int k = 0; k < ROW_DEPTH; k++) begin
        if (k < int'(u_writer.u_rows.count_r))
          assert ((row_entry[k][ROW_W_BITS-1:AXI_ADDR_W] != '0) &&
                  (row_entry[k][ROW_W_BITS-1:AXI_ADDR_W] <= 6'd32));
      end
      if (u_writer.row_active_r)
        assert ((u_writer.beats_left_r != '0) && (u_writer.beats_left_r <= 6'd32));
      if (stripe_seen_r) assert ((u_writer.seg_beats_r != '0) && (u_writer.seg_beats_r <= 6'd32));

      // row address sum
      assert (u_writer.x0_add_r <= 2'd2);
      if (stripe_seen_r) begin
        if (u_writer.x0_add_r == 2'd0) begin
          assert (end_t'(u_writer.row_addr_r) == u_props.g_base.row_start_r);
          assert (u_writer.step_r == addr_t'(i_base_pitch));
        end else begin
          assert (u_writer.row_addr_r == i_base_addr);
          assert (u_writer.step_r == addr_t'(stripe_x0_r));
          assert (u_props.g_base.row_start_r == end_t'(i_base_addr) + end_t'(stripe_x0_r));
          assert (stripe_rows_r == '0);
        end
        if (u_writer.x0_add_r == 2'd1)
          assert (u_writer.low_sum_r == {1'b0, i_base_addr[19:0]} + {1'b0, u_writer.step_r[19:0]});
      end else begin
        assert (u_writer.row_empty && !u_writer.row_active_r && !aw_valid);
        assert (u_props.g_base.count_r == '0);
      end

      // row buffer, active row and the burst on AW against the model
      if (!u_props.g_base.stopped_r && !i_stop) begin
        if (aw_valid) assert (u_props.g_base.count_r != '0);
        if (u_props.g_base.count_r != '0) begin
          assert (issued <= u_props.g_base.seg_beats_r[0]);
          assert (u_props.g_base.done_r < u_props.g_base.seg_beats_r[0]);
          if (!head_issued && (issued != '0)) assert (u_writer.row_active_r);
        end
        assert (32'(u_writer.u_rows.count_r) + 32'(ahead) == 32'(model_count));
        for (int k = 0; k < ROW_DEPTH; k++) begin
          if (k < int'(u_writer.u_rows.count_r)) begin
            assert (row_entry[k][AXI_ADDR_W-1:0] == u_props.g_base.seg_start_r[k+int'(ahead)][AXI_ADDR_W-1:0]);
            assert (row_entry[k][ROW_W_BITS-1:AXI_ADDR_W] == u_props.g_base.seg_beats_r[k+int'(ahead)]);
          end
        end
        for (int k = 0; k < SEGMENTS; k++) begin
          if (k < int'(u_props.g_base.count_r)) begin
            assert ((u_props.g_base.seg_beats_r[k] != '0) && (u_props.g_base.seg_beats_r[k] <= 6'd32));
            assert (u_props.g_base.seg_start_r[k][3:0] == '0);
            assert (u_props.g_base.seg_start_r[k] < (end_t'(1) << 39) + (end_t'(1) << 31));
          end
        end
        if (u_writer.row_active_r) begin
          assert (end_t'({u_writer.page_r, u_writer.page_beat_r, 4'h0}) == beat_addr(
              active_start, active_done
          ));
          assert (u_writer.beats_left_r == active_beats - active_done);
          assert (u_writer.beats_left_r != '0);
        end
        if (aw_valid)
          assert (end_t'(aw_addr) == beat_addr(
              u_props.g_base.seg_start_r[0], u_props.g_base.done_r
          ));
      end
    end
  end


  // burst lengths against the shape model
  localparam int unsigned LEN_DEPTH = 4;
  localparam int unsigned LEN_W = $clog2(AXI_MAX_BEATS + 1);

  logic [LEN_W-1:0] len_entry [LEN_DEPTH];
  int               len_count;
  int               lead;

  always_comb begin
    for (int k = 0; k < LEN_DEPTH; k++)
    len_entry[k] = u_writer.u_lengths.g_flops.mem[(int'(u_writer.u_lengths.g_flops.rd_ptr_r) + k) % LEN_DEPTH];
    len_count = int'(u_writer.u_lengths.count_r);
    lead = int'(u_props.lead_r);
  end

  always_comb begin
    if (i_rst_n && !init) begin
      assert (len_count <= LEN_DEPTH);
      assert (int'(u_writer.u_lengths.g_flops.wr_ptr_r) ==
              (int'(u_writer.u_lengths.g_flops.rd_ptr_r) + len_count) % LEN_DEPTH);
      assert (32'(u_props.beat_r) == 32'(u_writer.w_count_r));
      assert (lead == len_count - int'(aw_valid) || (lead == -1 && len_count == 0 && aw_valid));
      if (aw_valid && len_count != 0) assert (32'(len_entry[len_count-1]) == 32'(aw_len) + 1);
      if (lead == -1) assert (32'(u_props.lens_r[0]) == 32'(aw_len) + 1);
      if (len_count != 0)
        assert (32'(u_writer.w_count_r) < 32'(len_entry[0]));
        else assert (u_writer.w_count_r == '0);
      for (int k = 0; k < LEN_DEPTH; k++) begin
        if (k < len_count) assert ((len_entry[k] != '0) && (32'(len_entry[k]) <= AXI_MAX_BEATS));
        if (k < lead) assert (32'(u_props.lens_r[k]) == 32'(len_entry[k]));
      end
    end
  end

endmodule
