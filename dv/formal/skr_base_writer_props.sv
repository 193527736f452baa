// Base bursts of skr_base_writer: each inside its row segment, in row order.
module skr_base_writer_props
  import skr_pkg::*;
#(
    parameter int unsigned SEGMENTS = 10  // row segments announced and not yet all on AW
) (
    input logic                  i_clk,
    input logic                  i_rst_n,
    input logic                  i_enable,
    input addr_t                 i_base_addr,
    input logic  [         23:0] i_base_pitch,
    input logic                  i_stop,
    input logic                  i_freeze,
    input logic                  i_g_valid,
    input logic                  i_sos,
    input row_t                  i_row,
    input col_t                  i_col,
    input dim_t                  i_x0,
    input dim_t                  i_xe,
    input logic                  i_aw_valid,
    input logic                  i_aw_ready,
    input addr_t                 i_aw_addr,
    input logic  [AXI_LEN_W-1:0] i_aw_len,
    input logic                  i_w_valid,
    input logic                  i_w_ready,
    input logic                  i_w_last
);

  localparam int unsigned END_W = AXI_ADDR_W + 1;
  localparam int unsigned SEG_BEATS_W = 6;
  localparam int unsigned COUNT_W = $clog2(SEGMENTS + 1);

  typedef logic [END_W-1:0] end_t;
  typedef logic [SEG_BEATS_W-1:0] seg_beats_t;

  // BURST SHAPE
  // W runs at most the four bursts of the writer's length queue behind AW.
  skr_wr_burst_props #(
      .LEAD       (4),
      .COVER_BEATS(AXI_MAX_BEATS)
  ) u_bursts (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_aw_valid(i_aw_valid),
      .i_aw_ready(i_aw_ready),
      .i_aw_addr (i_aw_addr),
      .i_aw_len  (i_aw_len),
      .i_w_valid (i_w_valid),
      .i_w_ready (i_w_ready),
      .i_w_last  (i_w_last)
  );

  // STREAM
  // Samples are taken one clock after they arrive, as the writer registers them.
  logic sample_valid_r;
  logic sample_sos_r;
  row_t sample_row_r;
  col_t sample_col_r;
  dim_t sample_x0_r;
  dim_t sample_xe_r;
  logic take;
  logic row_first;
  logic stripe_first;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) sample_valid_r <= 1'b0;
    else sample_valid_r <= i_g_valid && !i_freeze && i_enable && !i_stop;
  end

  always_ff @(posedge i_clk) begin
    if (i_g_valid && !i_freeze) begin
      sample_sos_r <= i_sos;
      sample_row_r <= i_row;
      sample_col_r <= i_col;
      sample_x0_r  <= i_x0;
      sample_xe_r  <= i_xe;
    end
  end

  // A row segment holds the even columns of an even row's interior, one 16-bit pixel
  // each, so it starts x0 bytes into its row and takes xe - x0 bytes.
  assign take = sample_valid_r && !i_stop;
  assign stripe_first = take && sample_sos_r;
  assign row_first = take && !sample_row_r[0] && !sample_row_r[ROW_W-1] &&
      (sample_col_r == col_t'(sample_x0_r)) && (sample_xe_r > sample_x0_r);

  // SEGMENTS
  // Row segments of a stripe lie one pitch apart from base + x0, in row order.
  end_t                      row_start_r;  // start of the next row segment announced
  end_t       [SEGMENTS-1:0] seg_start_r;
  seg_beats_t [SEGMENTS-1:0] seg_beats_r;
  logic       [ COUNT_W-1:0] count_r;
  seg_beats_t                done_r;  // beats of the head segment with their address taken
  logic                      stopped_r;
  logic                      aw_take;
  logic                      seg_end;
  seg_beats_t                aw_beats;
  seg_beats_t                new_beats;

  assign aw_take   = i_aw_valid && i_aw_ready;
  assign aw_beats  = seg_beats_t'(i_aw_len) + 1'b1;
  assign seg_end   = aw_take && (count_r != '0) && (done_r + aw_beats >= seg_beats_r[0]);
  assign new_beats = seg_beats_t'((sample_xe_r - sample_x0_r + dim_t'(BEAT_BYTES - 1)) >> 4);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_stop) begin
      count_r <= '0;
      done_r  <= '0;
    end else begin
      if (seg_end) begin
        for (int k = 0; k + 1 < SEGMENTS; k++) begin
          seg_start_r[k] <= seg_start_r[k+1];
          seg_beats_r[k] <= seg_beats_r[k+1];
        end
        done_r <= '0;
      end else if (aw_take && (count_r != '0)) begin
        done_r <= done_r + aw_beats;
      end
      for (int k = 0; k < SEGMENTS; k++) begin
        if (row_first && (32'(count_r) - 32'(seg_end) == k)) begin
          seg_start_r[k] <= row_start_r;
          seg_beats_r[k] <= new_beats;
        end
      end
      count_r <= count_r + COUNT_W'(row_first) - COUNT_W'(seg_end);
    end
  end

  always_ff @(posedge i_clk) begin
    if (stripe_first) row_start_r <= end_t'(i_base_addr) + end_t'(sample_x0_r);
    else if (row_first) row_start_r <= row_start_r + end_t'(i_base_pitch);
  end

  // A stop drops the segments not yet written, and order is followed again from the
  // next stripe that starts with nothing on AW.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) stopped_r <= 1'b0;
    else if (i_stop) stopped_r <= 1'b1;
    else if (stripe_first && !i_aw_valid) stopped_r <= 1'b0;
  end

  // CHECKS
  end_t aw_end;
  end_t expected;
  logic order_ok;
  logic region_ok;
  logic room_ok;

  assign aw_end = end_t'(i_aw_addr) + end_t'(aw_beats) * end_t'(BEAT_BYTES);
  assign expected = seg_start_r[0] + end_t'(done_r) * end_t'(BEAT_BYTES);
  assign order_ok = !i_aw_valid || stopped_r || i_stop ||
      ((count_r != '0) && (end_t'(i_aw_addr) == expected));
  assign region_ok = !i_aw_valid || stopped_r || i_stop || (count_r == '0) ||
      (aw_end <= seg_start_r[0] + end_t'(seg_beats_r[0]) * end_t'(BEAT_BYTES));
  assign room_ok = !row_first || stopped_r || (32'(count_r) - 32'(seg_end) < SEGMENTS);

`ifdef FORMAL
  always_ff @(posedge i_clk) begin
    if (i_rst_n) begin
      assert (order_ok);
      assert (region_ok);
      assert (room_ok);
      cover (seg_end && !stopped_r && (count_r == COUNT_W'(2)) && (done_r != '0));
    end
  end
`else
  a_base_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) order_ok)
  else $error("skr_base_writer_props: base burst out of row order");

  a_base_region :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) region_ok)
  else $error("skr_base_writer_props: base burst outside its row segment");

  a_base_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) room_ok)
  else $error("skr_base_writer_props: more row segments open than the model holds");
`endif

endmodule
