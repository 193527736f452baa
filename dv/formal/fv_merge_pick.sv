// Proof environment of the merge's pick loop: staged records of a few stripes, then the merge.
module fv_merge_pick
  import skr_pkg::*;
  import skr_merge_pkg::*;
#(
    parameter int unsigned MAX_RECORDS = 6,  // staged records of a pass
    parameter int unsigned MAX_STRIPES = 3   // segments of a pass
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_pass_start,
    input logic i_stage,
    input dim_t i_stage_row,
    input logic i_segment_open,
    input logic i_merge_start,
    input logic i_room,  // the staging reader can take a record
    input logic i_choose
);

  // RESET
  logic init_r = 1'b1;

  always_ff @(posedge i_clk) init_r <= 1'b0;

  always_comb begin
    if (init_r) assume (!i_rst_n);
  end

  // STAGING
  // Records are staged with consecutive indices from each pass start, before the merge.
  // The key store position of record i is word i / 3 and lane i mod 3.
  stage_index_t       stage_index_r;
  key_pos_t           stage_pos_r;
  logic         [3:0] stripes_r;
  logic               staged_r;  // a record has been staged in this pass
  logic               merging_r;  // the merge has started in this pass

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_pass_start) begin
      stage_index_r <= '0;
      stage_pos_r   <= '0;
      stripes_r     <= '0;
      staged_r      <= 1'b0;
      merging_r     <= 1'b0;
    end else begin
      if (i_stage) begin
        stage_index_r <= stage_index_r + 1'b1;
        stage_pos_r   <= key_next(stage_pos_r);
        staged_r      <= 1'b1;
        if (i_segment_open) stripes_r <= stripes_r + 1'b1;
      end
      if (i_merge_start) merging_r <= 1'b1;
    end
  end

  // DESIGN
  logic                            pick;
  segment_t                        pick_segment;
  logic                            picked;
  stage_index_t                    picked_index;
  merge_key_t   [MAX_SEGMENTS-1:0] heads;
  logic                            fresh;
  logic                            tree_ok;
  logic                            tree_valid;
  dim_t                            tree_row;
  logic                            active_r;
  logic                            busy;

  skr_merge_heads u_heads (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_pass_start  (i_pass_start),
      .i_merge_start (i_merge_start),
      .i_stage       (i_stage),
      .i_stage_pos   (stage_pos_r),
      .i_stage_row   (i_stage_row),
      .i_segment_open(i_segment_open),
      .i_pick        (pick),
      .i_pick_segment(pick_segment),
      .o_picked      (picked),
      .o_picked_index(picked_index),
      .o_heads       (heads),
      .o_fresh       (fresh)
  );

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
  // The merge picks as the record merge does, whenever the tree's result is fresh and
  // the staging reader has room.
  assign pick = active_r && tree_ok && tree_valid && i_room;
  assign busy = active_r || !fresh;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) active_r <= 1'b0;
    else if (i_merge_start) active_r <= 1'b1;
    else if (tree_ok && !tree_valid) active_r <= 1'b0;
  end

  // RULES OF USE
  always_comb begin
    if (i_rst_n) begin
      if (i_stage) begin
        assume (!merging_r && !i_merge_start && !i_pass_start);
        assume (32'(stage_index_r) < MAX_RECORDS);
        assume (i_segment_open || staged_r);
        if (i_segment_open) assume (32'(stripes_r) < MAX_STRIPES);
      end
      if (i_merge_start) assume (!merging_r && !i_pass_start);
      if (i_pass_start) assume (!busy);
    end
  end

  // PROPERTIES
  skr_merge_heads_props u_props (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_pass_start  (i_pass_start),
      .i_stage       (i_stage),
      .i_stage_row   (i_stage_row),
      .i_segment_open(i_segment_open),
      .i_pick        (pick),
      .i_pick_segment(pick_segment),
      .i_picked      (picked),
      .i_picked_index(picked_index),
      .i_heads       (heads),
      .i_fresh       (fresh),
      .i_pick_open   (active_r && i_room),
      .i_choose      (i_choose)
  );

  // The tree's row is the head row of the segment it names.
  always_ff @(posedge i_clk) begin
    if (i_rst_n && pick) assert (tree_row == heads[pick_segment].row);
  end

  // INDUCTION INVARIANTS
  // The segment table, the key store and the tree stages are tied to the staged
  // records here, so that the proof closes by induction. They are proved along with
  // the properties.
  localparam int unsigned GROUP = 4;

  typedef struct packed {
    merge_key_t key;
    segment_t   segment;
  } node_t;

  // The lower of two nodes by {empty, row, segment}, which is the order of the picks.
  function automatic node_t lower(input node_t left, input node_t right);
    return ({left.key.empty, left.key.row, left.segment} <=
            {right.key.empty, right.key.row, right.segment}) ? left : right;
  endfunction

  // Nodes agree when both are empty or both hold the same head.
  function automatic logic same_node(input node_t a, input node_t b);
    return a.key.empty ? b.key.empty : (a == b);
  endfunction

  function automatic node_t lowest_of_four(input node_t n0, input node_t n1, input node_t n2,
                                           input node_t n3);
    return lower(lower(n0, n1), lower(n2, n3));
  endfunction

  dim_t         staged_row_r[MAX_RECORDS];
  stage_index_t seg_first_r [MAX_STRIPES];

  always_ff @(posedge i_clk) begin
    if (i_stage) begin
      staged_row_r[stage_index_r] <= i_stage_row;
      if (i_segment_open) seg_first_r[stripes_r] <= stage_index_r;
    end
  end

  node_t leaf[MAX_SEGMENTS];
  node_t level1[MAX_SEGMENTS/GROUP];
  node_t level2[MAX_SEGMENTS/(GROUP*GROUP)];
  node_t best;

  always_comb begin
    for (int seg = 0; seg < MAX_SEGMENTS; seg++)
    leaf[seg] = '{key: heads[seg], segment: segment_t'(seg)};
    for (int n = 0; n < MAX_SEGMENTS / GROUP; n++)
    level1[n] = lowest_of_four(leaf[GROUP*n], leaf[GROUP*n+1], leaf[GROUP*n+2], leaf[GROUP*n+3]);
    for (int n = 0; n < MAX_SEGMENTS / (GROUP * GROUP); n++)
    level2[n] =
        lowest_of_four(level1[GROUP*n], level1[GROUP*n+1], level1[GROUP*n+2], level1[GROUP*n+3]);
    best = lowest_of_four(level2[0], level2[1], level2[2], level2[3]);
  end

  // Records of segment seg run from its first index to the first index of the next one.
  function automatic stage_index_t seg_last(input int seg);
    if (seg + 1 < int'(stripes_r)) return seg_first_r[seg+1] - 1'b1;
    return stage_index_r - 1'b1;
  endfunction

  logic refreshing;

  assign refreshing = u_heads.step1_r || u_heads.step2_r;

  // The design keeps key store positions, word and lane, and these are their indices.
  // They are taken without wrapping, so that no far position can alias a near one.
  function automatic int position(input key_pos_t pos);
    return KEY_LANES * int'(pos.word) + int'(pos.lane);
  endfunction

  stage_index_t head_index[MAX_SEGMENTS];
  stage_index_t last_index[MAX_SEGMENTS];
  stage_index_t sel_index;
  stage_index_t sel_last;
  logic         lanes_ok;

  always_comb begin
    lanes_ok = !refreshing || ((u_heads.sel_pos_r.lane < key_lane_t'(KEY_LANES)) &&
        (u_heads.sel_last_r.lane < key_lane_t'(KEY_LANES)) &&
        (position(u_heads.sel_pos_r) < MAX_RECORDS) &&
        (position(u_heads.sel_last_r) < MAX_RECORDS));
    for (int seg = 0; seg < MAX_SEGMENTS; seg++) begin
      head_index[seg] = stage_index_t'(position(u_heads.head_pos_r[seg]));
      last_index[seg] = stage_index_t'(position(u_heads.last_pos_r[seg]));
      if (seg < int'(stripes_r))
        lanes_ok &= (u_heads.head_pos_r[seg].lane < key_lane_t'(KEY_LANES)) &&
            (u_heads.last_pos_r[seg].lane < key_lane_t'(KEY_LANES)) &&
            (position(
            u_heads.head_pos_r[seg]
        ) < MAX_RECORDS) && (position(
            u_heads.last_pos_r[seg]
        ) < MAX_RECORDS);
    end
  end

  assign sel_index = stage_index_t'(position(u_heads.sel_pos_r));
  assign sel_last  = stage_index_t'(position(u_heads.sel_last_r));


  always_comb begin
    if (i_rst_n) begin
      // staging
      assert (lanes_ok);
      assert (32'(stage_index_r) <= MAX_RECORDS);
      assert (32'(stripes_r) <= MAX_STRIPES);
      assert (staged_r == (stage_index_r != '0));
      assert (staged_r == (stripes_r != '0));
      assert (u_heads.seg_count_r == 7'(stripes_r));
      assert (u_props.stage_seen_r == staged_r);
      assert (u_props.stage_index_r == stage_index_r);
      if (staged_r) begin
        assert (u_props.segment_r == segment_t'(stripes_r - 1'b1));
        assert (u_props.stage_row_r == staged_row_r[stage_index_r-1'b1]);
        assert (seg_first_r[0] == '0);
      end
      assert (position(stage_pos_r) == int'(stage_index_r));
      assert (stage_pos_r.lane < key_lane_t'(KEY_LANES));
      for (int k = 0; k < MAX_RECORDS; k++) begin
        if (k < int'(stage_index_r)) begin
          if (k / KEY_LANES < int'(stage_pos_r.word) || merging_r)
            assert (u_heads.u_keys.mem[k/KEY_LANES][DIM_W*(k%KEY_LANES)+:DIM_W] == staged_row_r[k]);
            else assert (u_heads.fill_r[k%KEY_LANES] == staged_row_r[k]);
        end
      end
      for (int seg = 0; seg < MAX_STRIPES; seg++) begin
        if (seg < int'(stripes_r)) begin
          assert (seg_first_r[seg] < stage_index_r);
          if (seg + 1 < int'(stripes_r)) assert (seg_first_r[seg] < seg_first_r[seg+1]);
          assert (last_index[seg] == seg_last(seg));
          for (int k = 0; k + 1 < MAX_RECORDS; k++) begin
            if ((k >= int'(seg_first_r[seg])) && (k < int'(seg_last(seg))))
              assert (staged_row_r[k] <= staged_row_r[k+1]);
          end
          if (u_heads.head_valid_r[seg]) begin
            assert (head_index[seg] >= seg_first_r[seg]);
            assert (head_index[seg] <= seg_last(seg));
          end
        end
      end
      for (int seg = 0; seg < MAX_SEGMENTS; seg++) begin
        if (seg >= int'(stripes_r)) assert (!u_heads.head_valid_r[seg]);
      end
      if (!merging_r) begin
        assert (!active_r && !refreshing && u_heads.fresh_r);
        for (int seg = 0; seg < MAX_STRIPES; seg++) begin
          if (seg < int'(stripes_r)) begin
            assert (u_heads.head_valid_r[seg]);
            assert (head_index[seg] == seg_first_r[seg]);
            assert (u_heads.head_row_r[seg] == staged_row_r[seg_first_r[seg]]);
          end
        end
      end
    end
  end

  // Records of a segment below its bound have been picked.
  function automatic stage_index_t picked_bound(input int seg);
    if (refreshing && (int'(u_heads.sel_seg_r) == seg))
      return u_heads.step1_r ? sel_index : sel_index + 1'b1;
    if (u_heads.head_valid_r[seg]) return head_index[seg];
    return seg_last(seg) + 1'b1;
  endfunction

  // Picks made so far, from the bound of every segment, and the one being refreshed.
  stage_index_t picked_total;

  always_comb begin
    picked_total = '0;
    for (int seg = 0; seg < MAX_STRIPES; seg++) begin
      if (seg < int'(stripes_r)) picked_total += picked_bound(seg) - seg_first_r[seg];
    end
  end

  // The wait for a pick is no longer than the clocks since the last pick or the merge
  // start, which the refresh steps and the tree's tokens count.
  logic [2:0] wait_most;

  always_comb begin
    if (u_heads.step1_r) wait_most = 3'd0;
    else if (u_heads.step2_r) wait_most = 3'd1;
    else if (!u_tree.token_r[0]) wait_most = 3'd2;
    else if (!u_tree.token_r[1]) wait_most = 3'd3;
    else if (!u_tree.token_r[2]) wait_most = 3'd4;
    else wait_most = 3'd5;
  end

  always_comb begin
    if (i_rst_n) begin
      if (!merging_r)
        assert ((u_props.picks_r == '0) && (u_props.wait_r == '0));
        else begin
          assert (u_props.picks_r == picked_total + stage_index_t'(u_heads.step1_r));
          assert (u_props.wait_r <= wait_most);
        assert (u_heads.fresh_r == !refreshing);
        end
    end
  end

  always_comb begin
    if (i_rst_n && merging_r) begin
      // refresh after a pick
      assert (!(u_heads.step1_r && u_heads.step2_r));
      assert (!(refreshing && u_heads.fresh_r));
      assert (!pick || !refreshing);
      if (refreshing) begin
        assert (u_tree.token_r == '0);
        assert (int'(u_heads.sel_seg_r) < int'(stripes_r));
        assert (u_heads.head_valid_r[u_heads.sel_seg_r]);
        assert (sel_last == seg_last(int'(u_heads.sel_seg_r)));
        assert (sel_index >= seg_first_r[u_heads.sel_seg_r]);
        assert (sel_index <= sel_last);
        assert (u_props.pick_segment_r == u_heads.sel_seg_r);
        assert (u_props.pick_row_r == staged_row_r[sel_index]);
      end
      if (u_heads.step1_r) begin
        assert (head_index[u_heads.sel_seg_r] == sel_index);
        assert (u_heads.head_row_r[u_heads.sel_seg_r] == staged_row_r[sel_index]);
      end
      if (u_heads.step2_r) begin
        assert (u_heads.more_r == (sel_index != sel_last));
        assert (u_heads.head_row_r[u_heads.sel_seg_r] == staged_row_r[sel_index]);
        if (u_heads.more_r) begin
          assert (head_index[u_heads.sel_seg_r] == sel_index + 1'b1);
          assert (u_heads.key_row == staged_row_r[sel_index+1'b1]);
        end else begin
          assert (head_index[u_heads.sel_seg_r] == sel_index);
        end
      end

      // segment heads
      for (int seg = 0; seg < MAX_STRIPES; seg++) begin
        if ((seg < int'(stripes_r)) && u_heads.head_valid_r[seg] &&
            !(refreshing && (int'(u_heads.sel_seg_r) == seg))) begin
          assert (u_heads.head_row_r[seg] == staged_row_r[head_index[seg]]);
        end
      end

      // tree stages
      if (u_tree.token_r[0]) begin
        for (int n = 0; n < MAX_SEGMENTS / GROUP; n++)
        assert (same_node(u_tree.stage1_r[n], level1[n]));
      end
      if (u_tree.token_r[1]) begin
        assert (u_tree.token_r[0]);
        for (int n = 0; n < MAX_SEGMENTS / (GROUP * GROUP); n++)
        assert (same_node(u_tree.stage2_r[n], level2[n]));
      end
      if (u_tree.token_r[2]) begin
        assert (u_tree.token_r[1]);
        assert (same_node(u_tree.winner_r, best));
      end
      if (u_tree.token_r != '0) assert (u_heads.fresh_r);
    end
  end

  // picks against the staged records
  always_comb begin
    if (i_rst_n) begin
      if (!merging_r) assert (!u_props.last_valid_r && !u_props.picked_once_r);
      if (u_props.follow_r) begin
        assert (u_props.chosen_r.index < stage_index_r);
        assert (int'(u_props.chosen_r.segment) < int'(stripes_r));
        assert (u_props.chosen_r.row == staged_row_r[u_props.chosen_r.index]);
        assert (u_props.chosen_r.index >= seg_first_r[u_props.chosen_r.segment]);
        assert (u_props.chosen_r.index <= seg_last(int'(u_props.chosen_r.segment)));
        if (merging_r)
          assert (u_props.picked_once_r == (u_props.chosen_r.index < picked_bound(
              int'(u_props.chosen_r.segment)
          )));
      end
      if (u_props.last_valid_r) begin
        assert (u_props.last_r.index < stage_index_r);
        assert (int'(u_props.last_r.segment) < int'(stripes_r));
        assert (u_props.last_r.row == staged_row_r[u_props.last_r.index]);
        assert (u_props.last_r.index >= seg_first_r[u_props.last_r.segment]);
        assert (u_props.last_r.index <= seg_last(int'(u_props.last_r.segment)));
        assert (u_props.last_r.index < picked_bound(int'(u_props.last_r.segment)));
        for (int seg = 0; seg < MAX_STRIPES; seg++) begin
          if ((seg < int'(stripes_r)) && u_heads.head_valid_r[seg] &&
              !(u_heads.step2_r && !u_heads.more_r && (int'(u_heads.sel_seg_r) == seg)))
            assert ({u_heads.head_row_r[seg], segment_t'(seg), head_index[seg]} > u_props.last_r);
        end
      end
    end
  end

endmodule
