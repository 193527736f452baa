// Tile cap and budget selection of accepted keypoints of one stripe, in detection order.
module skr_select_core
  import skr_pkg::*;
  import skr_select_pkg::*;
#(
    parameter bit BUDGET_EN = 1'b1
) (
    input  logic      i_clk,
    input  logic      i_rst_n,
    input  logic      i_flush,
    input  budget_t   i_budget,
    // accepted keypoints from the refiner
    input  logic      i_acc_valid,
    output logic      o_acc_ready,
    input  keypoint_t i_acc,
    // completion of the stripe being taken
    input  row_t      i_rows_done,
    input  logic      i_stripe_end,
    // kept keypoints to the keypoint queue
    output logic      o_kept_valid,
    input  logic      i_kept_ready,
    output keypoint_t o_kept,
    // events
    output logic      o_drop_tile_cap,
    output logic      o_drop_budget,
    output tile_row_t o_oldest_row,     // of the oldest keypoint inside, while not idle
    output logic      o_idle
);

  localparam int unsigned OUT_DEPTH = 4;  // covers the two clocks of a store read
  localparam int unsigned OUT_COUNT_W = $clog2(OUT_DEPTH + 1);
  localparam row_slot_t LAST_SLOT = ROW_SLOT_W'(ROW_SLOTS - 1);

  function automatic row_slot_t next_slot(input row_slot_t slot);
    return (slot == LAST_SLOT) ? '0 : slot + 1'b1;
  endfunction

  // A two-bit slot number can name a fourth slot that does not exist, so
  // slots are picked by compare and the missing one reads as zero.
  function automatic logic [ROW_SLOTS-1:0] slot_hot(input row_slot_t slot);
    for (int unsigned index = 0; index < ROW_SLOTS; index++) begin
      slot_hot[index] = (slot == ROW_SLOT_W'(index));
    end
  endfunction

  // SETTINGS
  budget_t budget_r;
  logic    budget_on_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      budget_r    <= '0;
      budget_on_r <= 1'b0;
    end else begin
      budget_r    <= i_budget;
      budget_on_r <= BUDGET_EN && (i_budget != '0);
    end
  end

  // PIPELINE CONTROL
  logic                      advance;
  logic                      s1_valid_r;
  logic                      s1_end_r;
  keypoint_t                 s1_kp_r;
  logic                      s2_valid_r;
  stage_t                    s2_r;
  logic                      s3_valid_r;
  stage_t                    s3_r;
  logic                      s3_fire;
  logic                      take;

  // ROW SLOTS
  logic      [ROW_SLOTS-1:0] occupied_r;
  logic      [ROW_SLOTS-1:0] done_r;
  tile_row_t                 tile_row_r    [ROW_SLOTS];
  logic                      fill_open_r;
  row_slot_t                 fill_slot_r;
  tile_row_t                 fill_row_r;
  row_slot_t                 alloc_slot_r;
  row_slot_t                 rel_slot_r;
  logic                      rel_started_r;
  row_t                      rows_done_r;
  logic      [ROW_SLOTS-1:0] alloc_hot;
  logic      [ROW_SLOTS-1:0] fill_hot;
  logic      [ROW_SLOTS-1:0] rel_hot;

  assign alloc_hot = slot_hot(alloc_slot_r);
  assign fill_hot  = slot_hot(fill_slot_r);
  assign rel_hot   = slot_hot(rel_slot_r);

  // STAGE 1
  // A stripe end applies after the keypoint that waits here, since that keypoint
  // was taken before it.
  tile_row_t s1_tile_row;
  logic      s1_new_row;
  logic      s1_go;
  logic      end_now;
  stage_t    s1_stage;

  assign s1_tile_row = s1_kp_r.y_det[DIM_W-1:TILE_Y_W];
  assign s1_new_row = !fill_open_r || (s1_tile_row != fill_row_r);
  assign s1_go = s1_valid_r && advance && (!s1_new_row || !budget_on_r || !(|(occupied_r & alloc_hot)));
  assign o_acc_ready = !s1_valid_r || s1_go;
  assign take = i_acc_valid && o_acc_ready;
  assign end_now = (i_stripe_end && !take && !(s1_valid_r && !s1_go)) || (s1_go && s1_end_r);

  always_comb begin
    s1_stage.kp = s1_kp_r;
    s1_stage.strength = s1_kp_r.response[STRENGTH_W-1] ? -s1_kp_r.response : s1_kp_r.response;
    s1_stage.row_slot = s1_new_row ? alloc_slot_r : fill_slot_r;
    s1_stage.tile = s1_kp_r.x_det[TILE_X_W+:TILE_IDX_W];
    s1_stage.col = s1_kp_r.x_det[DIM_W-1:TILE_X_W];
    s1_stage.y = s1_kp_r.y_det[TILE_Y_W-1:0];
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      s1_valid_r <= 1'b0;
      s1_end_r   <= 1'b0;
    end else begin
      if (take) begin
        s1_valid_r <= 1'b1;
        s1_end_r   <= i_stripe_end;
      end else if (s1_go) begin
        s1_valid_r <= 1'b0;
        s1_end_r   <= 1'b0;
      end else if (s1_valid_r && i_stripe_end) begin
        s1_end_r <= 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (take) s1_kp_r <= i_acc;
  end

  // STAGES 2 AND 3
  logic   [MAX_ENTRIES-1:0] s2_stronger;
  count_t                   s2_count;
  count_t                   s3_count_r;
  logic                     grow;
  logic   [MAX_ENTRIES-1:0] s3_stronger_r;
  logic                     s3_prev_stronger_r;
  logic                     s2_prev_stronger;

  assign s2_prev_stronger = s3_valid_r && (s3_r.strength >= s2_r.strength);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      s2_valid_r <= 1'b0;
      s3_valid_r <= 1'b0;
    end else if (advance) begin
      s2_valid_r <= s1_go;
      s3_valid_r <= s2_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (advance) begin
      s2_r <= s1_stage;
      s3_r <= s2_r;
      s3_stronger_r <= s2_stronger;
      s3_prev_stronger_r <= s2_prev_stronger;
      s3_count_r <= s2_count + COUNT_W'(grow && (s3_r.row_slot == s2_r.row_slot) && (s3_r.tile == s2_r.tile));
    end
  end

  assign s3_fire = s3_valid_r && advance;

  // SELECTION
  logic                     cap_keep;
  logic                     topn_full;
  logic                     topn_keep;
  logic                     topn_evict;
  entry_t                   topn_entry;
  logic                     store;
  logic                     out_push;
  logic                     out_full;
  logic   [MAX_ENTRIES-1:0] s3_stronger;

  assign cap_keep = (s3_count_r < COUNT_W'(TILE_CAP));
  assign store = s3_fire && budget_on_r && topn_keep;
  assign grow = s3_fire && (budget_on_r ? !topn_full : cap_keep);
  assign advance = !(s3_valid_r && !budget_on_r && cap_keep && out_full);

  // The previous keypoint's own write is missing from the stronger flags
  // taken a stage earlier, so its result replaces the flag of its entry.
  logic      last_store_r;
  row_slot_t last_slot_r;
  tile_idx_t last_tile_r;
  entry_t    last_entry_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      last_store_r <= 1'b0;
    end else if (advance) begin
      last_store_r <= store;
    end
  end

  always_ff @(posedge i_clk) begin
    if (advance) begin
      last_slot_r  <= s3_r.row_slot;
      last_tile_r  <= s3_r.tile;
      last_entry_r <= topn_entry;
    end
  end

  always_comb begin
    s3_stronger = s3_stronger_r;
    if (last_store_r && (last_slot_r == s3_r.row_slot) && (last_tile_r == s3_r.tile)) begin
      s3_stronger[last_entry_r] = s3_prev_stronger_r;
    end
  end

  // EVENTS
  logic drop_tile_cap_r;
  logic drop_budget_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      drop_tile_cap_r <= 1'b0;
      drop_budget_r   <= 1'b0;
    end else begin
      drop_tile_cap_r <= s3_fire && !budget_on_r && !cap_keep;
      drop_budget_r   <= s3_fire && budget_on_r && topn_full;
    end
  end

  assign o_drop_tile_cap = drop_tile_cap_r;
  assign o_drop_budget   = drop_budget_r;

  // ROW SLOT STATE
  // A tile row may be released once it is complete and none of its
  // keypoints is still in the pipeline. Stage 1 needs no check, because a
  // keypoint that joins the open row never waits there and the done flag
  // trails i_rows_done by two clocks.
  logic [ROW_SLOTS-1:0] pending;
  logic                 rel_go;
  logic                 rel_valid;
  logic                 rel_empty;
  logic                 rel_free;
  logic                 alloc;

  always_comb begin
    for (int unsigned slot = 0; slot < ROW_SLOTS; slot++) begin
      pending[slot] = (s2_valid_r && (s2_r.row_slot == ROW_SLOT_W'(slot)))
          || (s3_valid_r && (s3_r.row_slot == ROW_SLOT_W'(slot)));
    end
  end

  assign alloc = s1_go && s1_new_row;
  assign rel_go = |(occupied_r & done_r & ~pending & rel_hot);
  assign rel_free = rel_go && rel_empty;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      occupied_r    <= '0;
      done_r        <= '0;
      fill_open_r   <= 1'b0;
      fill_slot_r   <= '0;
      fill_row_r    <= '0;
      alloc_slot_r  <= '0;
      rel_slot_r    <= '0;
      rel_started_r <= 1'b0;
      rows_done_r   <= '1;
      for (int unsigned slot = 0; slot < ROW_SLOTS; slot++) tile_row_r[slot] <= '0;
    end else begin
      rows_done_r <= i_rows_done;

      for (int unsigned slot = 0; slot < ROW_SLOTS; slot++) begin
        if (occupied_r[slot] && (rows_done_r >= $signed(
                {1'b0, tile_row_r[slot], TILE_Y_W'('1)}
            ))) begin
          done_r[slot] <= 1'b1;
        end
      end

      if (alloc) begin
        occupied_r[alloc_slot_r] <= budget_on_r;
        done_r[alloc_slot_r]     <= 1'b0;
        tile_row_r[alloc_slot_r] <= s1_tile_row;
        fill_slot_r              <= alloc_slot_r;
        fill_row_r               <= s1_tile_row;
        fill_open_r              <= 1'b1;
        alloc_slot_r             <= next_slot(alloc_slot_r);
        // No row is held with the budget off, so the release pointer follows.
        if (!budget_on_r) rel_slot_r <= next_slot(alloc_slot_r);
      end

      if (rel_valid) rel_started_r <= 1'b1;

      if (rel_free) begin
        occupied_r[rel_slot_r] <= 1'b0;
        done_r[rel_slot_r]     <= 1'b0;
        rel_slot_r             <= next_slot(rel_slot_r);
        rel_started_r          <= 1'b0;
      end

      // A stripe end completes at once every held tile row but the open one, so a
      // keypoint of the next stripe that waits for a row slot cannot hold it
      // back. The open row completes after the keypoint in stage 1.
      if (i_stripe_end) begin
        for (int unsigned slot = 0; slot < ROW_SLOTS; slot++) begin
          if (occupied_r[slot] && !(rel_free && (rel_slot_r == ROW_SLOT_W'(slot)))
              && !(fill_open_r && (fill_slot_r == ROW_SLOT_W'(slot)))) begin
            done_r[slot] <= 1'b1;
          end
        end
      end

      // Every tile row held so far, and the one being opened, is complete.
      if (end_now) begin
        fill_open_r <= 1'b0;
        for (int unsigned slot = 0; slot < ROW_SLOTS; slot++) begin
          if ((occupied_r[slot] && !(rel_free && (rel_slot_r == ROW_SLOT_W'(slot))))
              || (alloc && (alloc_slot_r == ROW_SLOT_W'(slot)))) begin
            done_r[slot] <= budget_on_r;
          end
        end
      end
    end
  end

  // LISTS
  logic                          rd_en_r;
  store_addr_t                   rd_addr_r;
  logic                          rd_data_valid_r;
  logic                          out_room;
  logic        [OUT_COUNT_W-1:0] out_count;
  logic                          out_empty;
  keypoint_t                     out_data;
  keypoint_t                     store_rd_data;
  store_addr_t                   rel_addr;

  skr_select_lists #(
      .LISTS_EN(BUDGET_EN)
  ) u_lists (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_flush      (i_flush),
      .i_clear      (alloc),
      .i_clear_slot (alloc_slot_r),
      .i_query_slot (s2_r.row_slot),
      .i_query_tile (s2_r.tile),
      .o_query_count(s2_count),
      .i_ins_slot   (s3_r.row_slot),
      .i_ins_tile   (s3_r.tile),
      .i_ins_grow   (grow),
      .i_ins_store  (store),
      .i_ins_evict  (topn_evict),
      .i_ins_entry  (topn_entry),
      .i_ins_y      (s3_r.y),
      .i_ins_col    (s3_r.col),
      .i_rel_slot   (rel_slot_r),
      .i_rel_en     (rel_go && out_room),
      .o_rel_valid  (rel_valid),
      .o_rel_addr   (rel_addr),
      .o_rel_empty  (rel_empty)
  );

  // OUTPUT QUEUE
  // The store is read from a register, a clock after the merge picks.
  assign out_room = (out_count + OUT_COUNT_W'(rd_en_r) + OUT_COUNT_W'(rd_data_valid_r))
      < OUT_COUNT_W'(OUT_DEPTH);
  assign out_push = rd_data_valid_r || (s3_fire && !budget_on_r && cap_keep);
  assign out_data = rd_data_valid_r ? store_rd_data : s3_r.kp;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      rd_en_r         <= 1'b0;
      rd_data_valid_r <= 1'b0;
    end else begin
      rd_en_r         <= rel_valid;
      rd_data_valid_r <= rd_en_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (rel_valid) rd_addr_r <= rel_addr;
  end

  skr_fifo #(
      .DEPTH(OUT_DEPTH),
      .WIDTH($bits(keypoint_t))
  ) u_out (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_flush(i_flush),
      .i_push (out_push),
      .i_data (out_data),
      .o_full (out_full),
      .i_pop  (o_kept_valid && i_kept_ready),
      .o_data (o_kept),
      .o_empty(out_empty),
      .o_count(out_count)
  );

  assign o_kept_valid = !out_empty;

  // BUDGET STORE
  if (BUDGET_EN) begin : g_budget
    skr_select_topn u_topn (
        .i_clk           (i_clk),
        .i_rst_n         (i_rst_n),
        .i_budget        (budget_r),
        .i_query_tile    (s2_r.tile),
        .i_query_strength(s2_r.strength),
        .o_query_stronger(s2_stronger),
        .i_update        (s3_fire && budget_on_r),
        .i_tile          (s3_r.tile),
        .i_strength      (s3_r.strength),
        .i_count         (s3_count_r),
        .i_stronger      (s3_stronger),
        .o_full          (topn_full),
        .o_keep          (topn_keep),
        .o_evict         (topn_evict),
        .o_entry         (topn_entry)
    );

    // The store is not accessed in reset, where the stage flops are not yet valid.
    skr_ram_1r1w #(
        .DEPTH(STORE_DEPTH),
        .WIDTH($bits(keypoint_t))
    ) u_store (
        .i_clk    (i_clk),
        .i_rst_n  (i_rst_n),
        .i_rd_en  (i_rst_n && rd_en_r),
        .i_rd_addr(rd_addr_r),
        .o_rd_data(store_rd_data),
        .i_wr_en  (i_rst_n && store),
        .i_wr_addr({s3_r.row_slot, s3_r.tile, topn_entry}),
        .i_wr_data(s3_r.kp)
    );
  end else begin : g_no_budget
    logic unused_budget;

    assign unused_budget = ^{budget_r, s3_stronger, rd_addr_r};
    assign s2_stronger   = '0;
    assign topn_full     = 1'b0;
    assign topn_keep     = 1'b0;
    assign topn_evict    = 1'b0;
    assign topn_entry    = '0;
    assign store_rd_data = '0;
  end

  // OLDEST ROW
  // Keypoints leave in detection order, so the oldest one inside is the first
  // found from the output queue back to stage 1. A row slot is freed no earlier
  // than the clock in which its last store read returns data, so that clock
  // takes the row from a register of its own.
  tile_row_t rd_data_row_r;
  tile_row_t rel_row;

  always_comb begin
    rel_row = '0;
    for (int unsigned slot = 0; slot < ROW_SLOTS; slot++) begin
      if (rel_slot_r == ROW_SLOT_W'(slot)) rel_row = tile_row_r[slot];
    end
  end

  always_ff @(posedge i_clk) begin
    if (rd_en_r) rd_data_row_r <= rel_row;
  end

  always_comb begin
    if (!out_empty) o_oldest_row = o_kept.y_det[DIM_W-1:TILE_Y_W];
    else if (rd_data_valid_r) o_oldest_row = rd_data_row_r;
    else if (|(occupied_r & rel_hot)) o_oldest_row = rel_row;
    else if (s3_valid_r) o_oldest_row = s3_r.kp.y_det[DIM_W-1:TILE_Y_W];
    else if (s2_valid_r) o_oldest_row = s2_r.kp.y_det[DIM_W-1:TILE_Y_W];
    else o_oldest_row = s1_tile_row;
  end

  assign o_idle = !s1_valid_r && !s2_valid_r && !s3_valid_r && (occupied_r == '0) && out_empty
      && !rd_en_r && !rd_data_valid_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  logic order_open_r;
  dim_t order_y_r;
  dim_t order_x_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      order_open_r <= 1'b0;
    end else begin
      if (take) begin
        order_open_r <= !i_stripe_end;
        order_y_r <= i_acc.y_det;
        order_x_r <= i_acc.x_det;
      end else if (i_stripe_end) begin
        order_open_r <= 1'b0;
      end
    end
  end

  a_detection_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
      take && !i_flush && order_open_r |-> (i_acc.y_det > order_y_r)
      || ((i_acc.y_det == order_y_r) && (i_acc.x_det >= order_x_r)))
  else $error("skr_select_core: keypoints out of detection order within a stripe");

  a_budget_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush) !o_idle |-> $stable(i_budget))
  else $error("skr_select_core: budget changed while keypoints are held");

  a_acc_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
      i_acc_valid && !o_acc_ready && i_rst_n && !i_flush |=> i_acc_valid && $stable(
      i_acc
  ))
  else $error("skr_select_core: input keypoint withdrawn or changed while waiting");

  a_kept_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
      o_kept_valid && !i_kept_ready && i_rst_n && !i_flush |=> o_kept_valid && $stable(
      o_kept
  ))
  else $error("skr_select_core: kept keypoint withdrawn or changed while waiting");

  a_no_join_released :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
      store |-> !(rel_started_r && (s3_r.row_slot == rel_slot_r)))
  else $error("skr_select_core: keypoint for a tile row already released");

  a_no_read_write_clash :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
      rd_en_r && store |-> rd_addr_r[STORE_ADDR_W-1-:ROW_SLOT_W] != s3_r.row_slot)
  else $error("skr_select_core: store read and written in one row slot");

  a_out_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
      !(rd_data_valid_r && s3_fire && !budget_on_r && cap_keep))
  else $error("skr_select_core: two pushes into the output queue");

  a_join_held_row :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
      s1_go && !s1_new_row && budget_on_r |-> |(occupied_r & ~done_r & fill_hot))
  else $error("skr_select_core: keypoint for a tile row already complete");

  a_ring_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
      alloc && budget_on_r |-> !(|(occupied_r & alloc_hot)))
  else $error("skr_select_core: row slot taken while in use");

  a_slot_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
      (alloc_slot_r <= LAST_SLOT) && (rel_slot_r <= LAST_SLOT) && (fill_slot_r <= LAST_SLOT))
  else $error("skr_select_core: row slot pointer out of range");
`endif

endmodule
