// Kept entries of every tile in flight, in detection order, and the merge that releases a tile row.
module skr_select_lists
  import skr_pkg::*;
  import skr_select_pkg::*;
#(
    parameter bit LISTS_EN = 1'b1
) (
    input  logic        i_clk,
    input  logic        i_rst_n,
    input  logic        i_flush,
    // row slot taken for a new tile row
    input  logic        i_clear,
    input  row_slot_t   i_clear_slot,
    // count of a tile, read a stage ahead of its insert
    input  row_slot_t   i_query_slot,
    input  tile_idx_t   i_query_tile,
    output count_t      o_query_count,
    // insert
    input  row_slot_t   i_ins_slot,
    input  tile_idx_t   i_ins_tile,
    input  logic        i_ins_grow,
    input  logic        i_ins_store,
    input  logic        i_ins_evict,
    input  entry_t      i_ins_entry,
    input  tile_y_t     i_ins_y,
    input  tile_col_t   i_ins_col,
    // release
    input  row_slot_t   i_rel_slot,
    input  logic        i_rel_en,
    output logic        o_rel_valid,
    output store_addr_t o_rel_addr,
    output logic        o_rel_empty
);

  localparam int unsigned KEY_W = 1 + TILE_Y_W + TILE_COL_W;
  localparam int unsigned TREE_LEVELS = TILE_IDX_W;

  typedef logic [KEY_W-1:0] key_t;

  count_t    count_r    [   ROW_SLOTS] [STRIPE_TILES];
  order_t    head       [   ROW_SLOTS] [STRIPE_TILES];  // first entry of each list
  tile_col_t tile_col   [   ROW_SLOTS] [STRIPE_TILES];

  // SLOT SELECTION
  // Row slots are picked by compare, because a two-bit slot number can name a
  // fourth slot that does not exist. Slot pointers never take that value.
  count_t    query_count[STRIPE_TILES];
  count_t    rel_count  [STRIPE_TILES];
  order_t    rel_head   [STRIPE_TILES];
  tile_col_t rel_col    [STRIPE_TILES];

  always_comb begin
    for (int unsigned tile = 0; tile < STRIPE_TILES; tile++) begin
      query_count[tile] = '0;
      rel_count[tile] = '0;
      rel_head[tile] = '0;
      rel_col[tile] = '0;
      for (int unsigned slot = 0; slot < ROW_SLOTS; slot++) begin
        if (i_query_slot == ROW_SLOT_W'(slot)) query_count[tile] = count_r[slot][tile];
        if (i_rel_slot == ROW_SLOT_W'(slot)) begin
          rel_count[tile] = count_r[slot][tile];
          rel_head[tile]  = head[slot][tile];
          rel_col[tile]   = tile_col[slot][tile];
        end
      end
    end
  end

  assign o_query_count = query_count[i_query_tile];

  // MERGE TREE
  // Tiles of one tile row never share a column, so the detected row and the
  // tile column order their heads exactly. An empty tile sorts last.
  key_t      key      [ STRIPE_TILES];
  key_t      tree_key [TREE_LEVELS+1] [STRIPE_TILES];
  tile_idx_t tree_tile[TREE_LEVELS+1] [STRIPE_TILES];
  tile_idx_t rel_tile;
  logic      rel_pop;

  always_comb begin
    for (int unsigned tile = 0; tile < STRIPE_TILES; tile++) begin
      if (rel_count[tile] == '0) key[tile] = '1;
      else key[tile] = {1'b0, rel_head[tile].y, rel_col[tile]};
      tree_key[0][tile]  = key[tile];
      tree_tile[0][tile] = TILE_IDX_W'(tile);
    end
    for (int unsigned level = 0; level < TREE_LEVELS; level++) begin
      for (int unsigned node = 0; node < STRIPE_TILES; node++) begin
        tree_key[level+1][node]  = '1;
        tree_tile[level+1][node] = '0;
      end
      for (int unsigned node = 0; node < (STRIPE_TILES >> (level + 1)); node++) begin
        if (tree_key[level][2*node+1] < tree_key[level][2*node]) begin
          tree_key[level+1][node]  = tree_key[level][2*node+1];
          tree_tile[level+1][node] = tree_tile[level][2*node+1];
        end else begin
          tree_key[level+1][node]  = tree_key[level][2*node];
          tree_tile[level+1][node] = tree_tile[level][2*node];
        end
      end
    end
  end

  assign rel_tile = tree_tile[TREE_LEVELS][0];
  assign o_rel_empty = tree_key[TREE_LEVELS][0][KEY_W-1];
  assign rel_pop = LISTS_EN && i_rel_en && !o_rel_empty;
  assign o_rel_valid = rel_pop;
  assign o_rel_addr = {i_rel_slot, rel_tile, rel_head[rel_tile].entry};

  // COUNTS
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      for (int unsigned slot = 0; slot < ROW_SLOTS; slot++) begin
        for (int unsigned tile = 0; tile < STRIPE_TILES; tile++) count_r[slot][tile] <= '0;
      end
    end else begin
      for (int unsigned slot = 0; slot < ROW_SLOTS; slot++) begin
        for (int unsigned tile = 0; tile < STRIPE_TILES; tile++) begin
          if (i_clear && (i_clear_slot == ROW_SLOT_W'(slot))) begin
            count_r[slot][tile] <= '0;
          end else if (i_ins_grow && (i_ins_slot == ROW_SLOT_W'(slot))
                       && (i_ins_tile == TILE_IDX_W'(tile))) begin
            count_r[slot][tile] <= count_r[slot][tile] + 1'b1;
          end else if (rel_pop && (i_rel_slot == ROW_SLOT_W'(slot))
                       && (rel_tile == TILE_IDX_W'(tile))) begin
            count_r[slot][tile] <= count_r[slot][tile] - 1'b1;
          end
        end
      end
    end
  end

  // LISTS
  // An evicted entry leaves its place, the entries after it move up and the
  // new one goes last. A release pops the head.
  if (LISTS_EN) begin : g_lists
    for (genvar slot = 0; slot < ROW_SLOTS; slot++) begin : g_slot
      for (genvar tile = 0; tile < STRIPE_TILES; tile++) begin : g_tile
        order_t                      list_r        [MAX_ENTRIES];
        tile_col_t                   col_r;
        logic                        insert;
        logic                        pop;
        logic      [MAX_ENTRIES-1:0] at_evicted;
        logic      [MAX_ENTRIES-1:0] after_evicted;
        count_t                      last;
        order_t                      new_order;
        logic                        seen;

        assign insert = i_ins_store && (i_ins_slot == ROW_SLOT_W'(slot))
            && (i_ins_tile == TILE_IDX_W'(tile));
        assign pop = rel_pop && (i_rel_slot == ROW_SLOT_W'(slot)) && (rel_tile == TILE_IDX_W'(tile));
        assign last = i_ins_evict ? count_r[slot][tile] - 1'b1 : count_r[slot][tile];
        assign new_order = '{entry: i_ins_entry, y: i_ins_y};

        always_comb begin
          for (int unsigned position = 0; position < MAX_ENTRIES; position++) begin
            at_evicted[position] = i_ins_evict && (COUNT_W'(position) < count_r[slot][tile])
                && (list_r[position].entry == i_ins_entry);
          end
          seen = 1'b0;
          for (int unsigned position = 0; position < MAX_ENTRIES; position++) begin
            seen = seen || at_evicted[position];
            after_evicted[position] = seen;
          end
        end

        always_ff @(posedge i_clk) begin
          for (int unsigned position = 0; position < MAX_ENTRIES; position++) begin
            if (insert && (COUNT_W'(position) == last)) begin
              list_r[position] <= new_order;
            end else if (position + 1 < MAX_ENTRIES) begin
              if (pop || (insert && after_evicted[position])) begin
                list_r[position] <= list_r[position+1];
              end
            end
          end
          if (insert) col_r <= i_ins_col;
        end

        assign head[slot][tile] = list_r[0];
        assign tile_col[slot][tile] = col_r;

`ifndef SYNTHESIS
        a_evicted_listed :
        assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
            insert && i_ins_evict |-> $onehot(
            at_evicted
        ))
        else $error("skr_select_lists: evicted entry not in its list");

        a_one_stripe :
        assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
            insert && (count_r[slot][tile] != '0) |-> col_r == i_ins_col)
        else $error("skr_select_lists: two tile columns share a tile list");
`endif
      end
    end
  end else begin : g_no_lists
    logic unused_insert;

    assign unused_insert = ^{i_ins_entry, i_ins_y, i_ins_col};
    always_comb begin
      for (int unsigned slot = 0; slot < ROW_SLOTS; slot++) begin
        for (int unsigned tile = 0; tile < STRIPE_TILES; tile++) begin
          head[slot][tile] = '0;
          tile_col[slot][tile] = '0;
        end
      end
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  count_t ins_count;

  always_comb begin
    ins_count = '0;
    for (int unsigned slot = 0; slot < ROW_SLOTS; slot++) begin
      if (i_ins_slot == ROW_SLOT_W'(slot)) ins_count = count_r[slot][i_ins_tile];
    end
  end

  a_slot_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
      (!(i_ins_grow || i_ins_store) || (i_ins_slot < ROW_SLOT_W'(ROW_SLOTS)))
      && (!i_rel_en || (i_rel_slot < ROW_SLOT_W'(ROW_SLOTS)))
      && (!i_clear || (i_clear_slot < ROW_SLOT_W'(ROW_SLOTS))))
  else $error("skr_select_lists: row slot out of range");

  a_insert_not_released :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
      (i_ins_grow || i_ins_store) && rel_pop |-> i_ins_slot != i_rel_slot)
  else $error("skr_select_lists: insert into the tile row being released");

  a_clear_free_slot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
      i_clear |-> !((i_ins_grow || i_ins_store) && i_ins_slot == i_clear_slot)
      && !(rel_pop && i_rel_slot == i_clear_slot))
  else $error("skr_select_lists: cleared row slot in use");

  a_list_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
      i_ins_store && !i_ins_evict |-> ins_count < COUNT_W'(MAX_ENTRIES))
  else $error("skr_select_lists: list overflow");

  a_count_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
      i_ins_grow |-> ins_count < COUNT_W'(TILE_CAP))
  else $error("skr_select_lists: count overflow");
`endif

endmodule
