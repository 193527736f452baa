// Segment table, key store and the head key of every segment.
module skr_merge_heads
  import skr_pkg::*;
  import skr_merge_pkg::*;
(
    input  logic                            i_clk,
    input  logic                            i_rst_n,
    input  logic                            i_pass_start,
    input  logic                            i_merge_start,
    // staged records
    input  logic                            i_stage,
    input  key_pos_t                        i_stage_pos,
    input  dim_t                            i_stage_row,
    input  logic                            i_segment_open,
    // picks
    input  logic                            i_pick,
    input  segment_t                        i_pick_segment,
    output logic                            o_picked,
    output stage_index_t                    o_picked_index,
    // heads to the min tree
    output merge_key_t   [MAX_SEGMENTS-1:0] o_heads,
    output logic                            o_fresh
);

  localparam int unsigned SEG_COUNT_W = SEGMENT_W + 1;
  localparam key_lane_t LAST_LANE = key_lane_t'(KEY_LANES - 1);

  // SEGMENT TABLE
  key_pos_t                    head_pos_r   [MAX_SEGMENTS];
  key_pos_t                    last_pos_r   [MAX_SEGMENTS];
  dim_t                        head_row_r   [MAX_SEGMENTS];
  logic     [MAX_SEGMENTS-1:0] head_valid_r;
  logic     [ SEG_COUNT_W-1:0] seg_count_r;
  segment_t                    write_seg;

  assign write_seg = i_segment_open ? segment_t'(seg_count_r) : segment_t'(seg_count_r - 1'b1);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_pass_start) seg_count_r <= '0;
    else if (i_stage && i_segment_open) seg_count_r <= seg_count_r + 1'b1;
  end

  // REFRESH
  // A pick reads the segment's head and last position, then the word holding its
  // next record's key, and writes both back, three clocks in all.
  logic      step1_r;
  logic      step2_r;
  logic      more;
  logic      more_r;
  segment_t  sel_seg_r;
  key_pos_t  sel_pos_r;
  key_pos_t  sel_last_r;
  key_pos_t  next_pos;
  key_lane_t key_lane_r;
  logic      key_read;
  key_data_t key_rdata;
  dim_t      key_row;
  logic      fresh_r;

  always_ff @(posedge i_clk) begin
    if (i_pick) begin
      sel_seg_r  <= i_pick_segment;
      sel_pos_r  <= head_pos_r[i_pick_segment];
      sel_last_r <= last_pos_r[i_pick_segment];
    end
  end

  assign more = (sel_pos_r != sel_last_r);
  assign next_pos = key_next(sel_pos_r);
  assign key_read = step1_r && more;

  always_ff @(posedge i_clk) begin
    if (key_read) key_lane_r <= next_pos.lane;
  end

  always_comb begin
    key_row = key_rdata[0];
    for (int lane = 1; lane < KEY_LANES; lane++) begin
      if (key_lane_r == key_lane_t'(lane)) key_row = key_rdata[lane];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      step1_r <= 1'b0;
      step2_r <= 1'b0;
      more_r  <= 1'b0;
      fresh_r <= 1'b1;
    end else begin
      step1_r <= i_pick;
      step2_r <= step1_r;
      more_r  <= more;
      if (i_pick) fresh_r <= 1'b0;
      else if (step2_r) fresh_r <= 1'b1;
    end
  end

  assign o_picked = step1_r;
  assign o_picked_index = key_index(sel_pos_r);
  assign o_fresh = fresh_r;

  // Staging fills the table and the merge walks it, never in the same clock.
  always_ff @(posedge i_clk) begin
    if (i_stage) begin
      last_pos_r[write_seg] <= i_stage_pos;
      if (i_segment_open) begin
        head_pos_r[write_seg] <= i_stage_pos;
        head_row_r[write_seg] <= i_stage_row;
      end
    end else begin
      if (key_read) head_pos_r[sel_seg_r] <= next_pos;
      if (step2_r && more_r) head_row_r[sel_seg_r] <= key_row;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_pass_start) head_valid_r <= '0;
    else if (i_stage && i_segment_open) head_valid_r[write_seg] <= 1'b1;
    else if (step2_r) head_valid_r[sel_seg_r] <= more_r;
  end

  for (genvar seg = 0; seg < MAX_SEGMENTS; seg++) begin : g_head
    assign o_heads[seg] = '{empty: !head_valid_r[seg], row: head_row_r[seg]};
  end

  // KEY WORD FILL
  // Rows wait in the fill register until their word is complete. The merge start
  // writes a partly filled last word, since no record is staged after it.
  logic      [KEY_LANES-2:0][DIM_W-1:0] fill_r;
  logic                                 key_write_full;
  logic                                 key_write_last;
  logic                                 key_write;
  key_data_t                            key_wdata;

  always_ff @(posedge i_clk) begin
    for (int lane = 0; lane < KEY_LANES - 1; lane++) begin
      if (i_stage && i_stage_pos.lane == key_lane_t'(lane)) fill_r[lane] <= i_stage_row;
    end
  end

  assign key_write_full = i_stage && (i_stage_pos.lane == LAST_LANE);
  assign key_write_last = i_merge_start && (i_stage_pos.lane != '0);
  assign key_write = key_write_full || key_write_last;
  assign key_wdata = {i_stage_row, fill_r};

  // KEY STORE
  skr_ram_sp #(
      .DEPTH(KEY_WORDS),
      .WIDTH(KEY_DATA_W)
  ) u_keys (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_en   (key_write || key_read),
      .i_we   (key_write),
      .i_addr (key_write ? i_stage_pos.word : next_pos.word),
      .i_wdata(key_wdata),
      .o_rdata(key_rdata)
  );

  // ASSERTIONS
`ifndef SYNTHESIS
  logic merge_started_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_pass_start) merge_started_r <= 1'b0;
    else if (i_merge_start) merge_started_r <= 1'b1;
  end

  a_one_user :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(i_stage && (key_read || step2_r || i_pick)))
  else $error("skr_merge_heads: staging and merge in the same clock");

  a_last_word_alone :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      key_write_last |-> !(i_stage || i_pick || key_read || step2_r))
  else $error("skr_merge_heads: last key word written during a pick");

  a_stage_before_merge :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_stage |-> !merge_started_r)
  else $error("skr_merge_heads: record staged after the merge start");

  a_segments :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_stage && i_segment_open |-> seg_count_r < SEG_COUNT_W'(MAX_SEGMENTS))
  else $error("skr_merge_heads: more segments than the table holds");

  a_pick_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_pick |-> head_valid_r[i_pick_segment])
  else $error("skr_merge_heads: pick of an empty segment");

  a_pick_spacing :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_pick |-> fresh_r && !step1_r && !step2_r)
  else $error("skr_merge_heads: pick before the last one was written back");
`endif

endmodule
