// Segment table, key store and the head key of every segment.
module skr_merge_heads
  import skr_pkg::*;
  import skr_merge_pkg::*;
(
    input  logic                            i_clk,
    input  logic                            i_rst_n,
    input  logic                            i_pass_start,
    // staged records
    input  logic                            i_stage,
    input  stage_index_t                    i_stage_index,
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

  // SEGMENT TABLE
  stage_index_t                    head_index_r [MAX_SEGMENTS];
  stage_index_t                    last_index_r [MAX_SEGMENTS];
  dim_t                            head_row_r   [MAX_SEGMENTS];
  logic         [MAX_SEGMENTS-1:0] head_valid_r;
  logic         [ SEG_COUNT_W-1:0] seg_count_r;
  segment_t                        write_seg;

  assign write_seg = i_segment_open ? segment_t'(seg_count_r) : segment_t'(seg_count_r - 1'b1);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_pass_start) seg_count_r <= '0;
    else if (i_stage && i_segment_open) seg_count_r <= seg_count_r + 1'b1;
  end

  // REFRESH
  // A pick reads the segment's head and last index, then the key of its next record,
  // and writes both back, three clocks in all.
  logic         step1_r;
  logic         step2_r;
  logic         more;
  logic         more_r;
  segment_t     sel_seg_r;
  stage_index_t sel_index_r;
  stage_index_t sel_last_r;
  stage_index_t next_index;
  logic         key_read;
  dim_t         key_rdata;
  logic         fresh_r;

  always_ff @(posedge i_clk) begin
    if (i_pick) begin
      sel_seg_r   <= i_pick_segment;
      sel_index_r <= head_index_r[i_pick_segment];
      sel_last_r  <= last_index_r[i_pick_segment];
    end
  end

  assign more = (sel_index_r != sel_last_r);
  assign next_index = sel_index_r + 1'b1;
  assign key_read = step1_r && more;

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
  assign o_picked_index = sel_index_r;
  assign o_fresh = fresh_r;

  // Staging fills the table and the merge walks it, never in the same clock.
  always_ff @(posedge i_clk) begin
    if (i_stage) begin
      last_index_r[write_seg] <= i_stage_index;
      if (i_segment_open) begin
        head_index_r[write_seg] <= i_stage_index;
        head_row_r[write_seg]   <= i_stage_row;
      end
    end else begin
      if (key_read) head_index_r[sel_seg_r] <= next_index;
      if (step2_r && more_r) head_row_r[sel_seg_r] <= key_rdata;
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

  // KEY STORE
  skr_ram_sp #(
      .DEPTH(STAGE_MAX_RECORDS),
      .WIDTH(DIM_W)
  ) u_keys (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_en   (i_stage || key_read),
      .i_we   (i_stage),
      .i_addr (i_stage ? i_stage_index : next_index),
      .i_wdata(i_stage_row),
      .o_rdata(key_rdata)
  );

  // ASSERTIONS
`ifndef SYNTHESIS
  a_one_user :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(i_stage && (key_read || step2_r || i_pick)))
  else $error("skr_merge_heads: staging and merge in the same clock");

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
