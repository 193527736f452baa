// Pick order of the record merge: sorted by row, segment and staging order, each record once.
module skr_merge_heads_props
  import skr_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input logic i_pass_start,
    input logic i_stage,
    input dim_t i_stage_row,
    input logic i_segment_open,
    input logic i_pick,
    input logic [SEGMENT_W-1:0] i_pick_segment,
    input logic i_picked,
    input logic [STAGE_INDEX_W-1:0] i_picked_index,
    input logic [MAX_SEGMENTS-1:0][DIM_W:0] i_heads,  // empty flag over the row
    input logic i_fresh,
    input logic i_pick_open,  // merging, with read room, not stopped or overflowed
    input logic i_choose  // follow the record staged in this clock
);

  localparam int unsigned PICK_CLOCKS = 6;  // pick, head refresh and the tree's three stages
  localparam int unsigned WAIT_W = $clog2(PICK_CLOCKS);

  typedef logic [SEGMENT_W-1:0] segment_t;
  typedef logic [STAGE_INDEX_W-1:0] stage_index_t;

  typedef struct packed {
    dim_t         row;
    segment_t     segment;
    stage_index_t index;
  } order_t;

  // HEADS
  logic [MAX_SEGMENTS-1:0] head_empty;
  dim_t                    head_row   [MAX_SEGMENTS];

  for (genvar seg = 0; seg < MAX_SEGMENTS; seg++) begin : g_head
    assign head_empty[seg] = i_heads[seg][DIM_W];
    assign head_row[seg]   = i_heads[seg][DIM_W-1:0];
  end

  // STAGING ORDER
  // Records of a pass are numbered from 0 as they are staged, and rows of one segment
  // arrive in order, which the sort relies on.
  logic         stage_seen_r;
  dim_t         stage_row_r;
  segment_t     segment_r;
  segment_t     stage_segment;
  stage_index_t stage_index_r;

  assign stage_segment = i_segment_open ? (stage_seen_r ? segment_r + 1'b1 : '0) : segment_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_pass_start) begin
      stage_seen_r  <= 1'b0;
      segment_r     <= '0;
      stage_index_r <= '0;
    end else if (i_stage) begin
      stage_seen_r  <= 1'b1;
      segment_r     <= stage_segment;
      stage_row_r   <= i_stage_row;
      stage_index_r <= stage_index_r + 1'b1;
    end
  end

  // PICKS
  // A pick names its segment and row, and its staging index follows a clock later.
  logic     pick_r;
  dim_t     pick_row_r;
  segment_t pick_segment_r;
  logic     last_valid_r;
  order_t   last_r;
  order_t   picked;

  assign picked = '{row: pick_row_r, segment: pick_segment_r, index: i_picked_index};

  always_ff @(posedge i_clk) begin
    if (i_pick) begin
      pick_row_r     <= head_row[i_pick_segment];
      pick_segment_r <= i_pick_segment;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_pass_start) last_valid_r <= 1'b0;
    else if (i_picked) begin
      last_valid_r <= 1'b1;
      last_r       <= picked;
    end
  end

  // PROGRESS
  // Clocks in a row in which the merge could pick, holds a record not yet picked and
  // does not pick.
  stage_index_t              picks_r;
  logic                      waiting;
  logic         [WAIT_W-1:0] wait_r;

  assign waiting = i_pick_open && (picks_r != stage_index_r) && !i_pick;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_pass_start) picks_r <= '0;
    else if (i_pick) picks_r <= picks_r + 1'b1;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_pass_start || !waiting) wait_r <= '0;
    else wait_r <= wait_r + 1'b1;
  end

  // CHOSEN RECORD
  // One staged record is followed and must be picked exactly once, with its own row
  // and segment. The choice is free, so every record is covered.
  logic   follow_r;
  order_t chosen_r;
  logic   picked_once_r;
  logic   chosen_pick;
  logic   all_empty;

  assign chosen_pick = follow_r && i_picked && (i_picked_index == chosen_r.index);

  assign all_empty   = &head_empty;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_pass_start) begin
      follow_r      <= 1'b0;
      picked_once_r <= 1'b0;
    end else if (i_choose && i_stage && !follow_r) begin
      follow_r <= 1'b1;
      chosen_r <= '{row: i_stage_row, segment: stage_segment, index: stage_index_r};
    end else if (chosen_pick) begin
      picked_once_r <= 1'b1;
    end
  end

  // PROPERTIES
  logic rows_in_order;
  logic pick_sorted;
  logic pick_true;
  logic all_picked;

  assign rows_in_order = !i_stage || i_segment_open || !stage_seen_r || (i_stage_row >= stage_row_r);
  assign pick_sorted = !i_picked || !last_valid_r || (picked > last_r);
  assign pick_true = !chosen_pick || (!picked_once_r && (picked == chosen_r));
  assign all_picked = !(follow_r && i_fresh && all_empty && !i_stage) || picked_once_r;

`ifdef FORMAL
  always_comb begin
    if (i_rst_n) assume (rows_in_order);
  end

  always_ff @(posedge i_clk) begin
    if (i_rst_n) begin
      assert (!i_pick || !head_empty[i_pick_segment]);
      assert (pick_sorted);
      assert (pick_true);
      assert (all_picked);
      assert (!waiting || (32'(wait_r) < PICK_CLOCKS - 1));
      cover (follow_r && picked_once_r && all_empty && (chosen_r.index != '0));
      cover (i_pick && (picks_r != '0) && (32'(wait_r) == PICK_CLOCKS - 1));
      cover (i_picked && last_valid_r && (picked.row == last_r.row) &&
             (picked.segment != last_r.segment));
    end
  end
`else
  a_rows_in_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) rows_in_order)
  else $error("skr_merge_heads_props: staged rows of a segment went back");

  a_pick_full :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_pick |-> !head_empty[i_pick_segment])
  else $error("skr_merge_heads_props: pick of an empty segment");

  a_pick_sorted :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) pick_sorted)
  else $error("skr_merge_heads_props: picks out of row, segment and staging order");

  a_pick_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) pick_true && all_picked)
  else $error("skr_merge_heads_props: staged record not picked exactly once");

  a_pick_progress :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) waiting |-> 32'(wait_r) < PICK_CLOCKS - 1)
  else $error("skr_merge_heads_props: no pick within the bound while the merge could pick");
`endif

endmodule
