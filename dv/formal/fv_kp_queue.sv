// Proof environment of skr_kp_queue: free keypoints in detection order and a free release side.
module fv_kp_queue
  import skr_pkg::*;
#(
    parameter int unsigned DEPTH = 4,
    parameter int unsigned CAP   = TILE_CAP,
    parameter int unsigned COLS  = 8          // tile columns the keypoints use
) (
    input logic       i_clk,
    input logic       i_rst_n,
    input logic       i_flush,
    input dim_t       i_frame_h,
    input logic       i_cap_en,
    input logic       i_push_valid,
    input dim_t       i_x,
    input dim_t       i_y,
    input logic [7:0] i_first_row,
    input logic [7:0] i_newest_row,
    input logic       i_ori_idle,
    input logic       i_kp_ready,
    input logic       i_pick
);

  localparam int unsigned ROW_COUNT_W = 8;
  localparam int unsigned COUNT_W = $clog2(DEPTH + 1);

  typedef logic [ROW_COUNT_W-1:0] row_count_t;

  // RESET
  logic init_r = 1'b1;

  always_ff @(posedge i_clk) init_r <= 1'b0;

  always_comb begin
    if (init_r) assume (!i_rst_n);
  end

  // DESIGN
  // Only the detected position of a keypoint reaches the cap and the release.
  keypoint_t  push_kp;
  logic       push_ready;
  logic       drop_tile_cap;
  logic       kp_valid;
  keypoint_t  kp;
  row_count_t ori_first_row;
  logic       reserve_valid;
  row_count_t reserve;
  logic       idle;

  always_comb begin
    push_kp       = '0;
    push_kp.x_det = i_x;
    push_kp.y_det = i_y;
  end

  skr_kp_queue #(
      .ROW_COUNT_W(ROW_COUNT_W),
      .DEPTH      (DEPTH),
      .CAP        (CAP)
  ) u_queue (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_flush         (i_flush),
      .i_frame_h       (i_frame_h),
      .i_cap_en        (i_cap_en),
      .i_push_valid    (i_push_valid),
      .o_push_ready    (push_ready),
      .i_push_kp       (push_kp),
      .i_push_first_row(i_first_row),
      .o_drop_tile_cap (drop_tile_cap),
      .i_newest_row    (i_newest_row),
      .i_ori_idle      (i_ori_idle),
      .o_kp_valid      (kp_valid),
      .i_kp_ready      (i_kp_ready),
      .o_kp            (kp),
      .o_ori_first_row (ori_first_row),
      .o_reserve_valid (reserve_valid),
      .o_reserve       (reserve),
      .o_idle          (idle)
  );

  // PROPERTIES
  // The oldest keypoint held waits in the output register, then at the FIFO head, then
  // in the push register.
  row_count_t oldest_row;

  assign oldest_row = u_queue.out_valid_r ?
      u_queue.out_first_row_r + row_count_t'(u_queue.out_kp_r.y_det) : !u_queue.empty ?
      u_queue.head_first_row + row_count_t'(u_queue.head_kp.y_det) :
      u_queue.push_first_row_r + row_count_t'(u_queue.push_kp_r.y_det);

  skr_kp_queue_props #(
      .ROW_COUNT_W(ROW_COUNT_W),
      .DEPTH      (DEPTH),
      .CAP        (CAP),
      .COLS       (COLS)
  ) u_props (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_flush     (i_flush),
      .i_cap_en    (i_cap_en),
      .i_push_valid(i_push_valid),
      .i_push_ready(push_ready),
      .i_x         (i_x),
      .i_y         (i_y),
      .i_first_row (i_first_row),
      .i_push      (u_queue.push),
      .i_drop      (u_queue.drop),
      .i_count     (u_queue.count + COUNT_W'(u_queue.out_valid_r) + COUNT_W'(u_queue.push_r)),
      .i_head_row  (oldest_row),
      .i_pick      (i_pick)
  );

  // SETTINGS
  // The budget, and with it the cap, changes only across a flush. Keypoints lie in the
  // stripe's tile columns.
  logic cap_prev_r;

  always_ff @(posedge i_clk) cap_prev_r <= i_cap_en;

  always_comb begin
    if (i_rst_n && !init_r && !i_flush) assume (i_cap_en == cap_prev_r);
    if (i_push_valid) assume (32'(i_x) < COLS * TILE_W);
  end

  // INDUCTION INVARIANTS
  // The cap proof closes by induction with these, which tie the queue's per-column
  // counts to the followed tile.
  always_comb begin
    if (i_rst_n && !init_r && !i_flush) begin
      assert (u_props.row_valid_r == u_queue.row_valid_r);
      if (u_props.row_valid_r) begin
        assert (u_props.first_row_r == u_queue.row_base_r);
        assert (u_props.tile_row_r == u_queue.tile_row_r);
      end
      for (int c = 0; c < 8; c++) begin
        if (i_cap_en) begin
          assert (32'(u_queue.tile_count_r[c]) <= CAP);
          assert (u_props.seen_r[c] == (u_queue.tile_count_r[c] != '0));
        end
      end
      if (u_props.follow_r) begin
        assert (u_props.row_valid_r && (u_props.first_row_r == u_props.follow_first_r) &&
                (u_props.tile_row_r == u_props.follow_row_r));
        assert (u_props.seen_r[u_props.follow_col_r]);
        if (i_cap_en)
          assert (32'(u_props.kept_r) == 32'(u_queue.tile_count_r[u_props.follow_col_r]));
      end
    end
  end

`ifdef FV_KP_BOUND
  // DETECTION ORDER AND RETENTION
  // Each stripe's first row is a multiple of 32 on the counter, past every row of the
  // stripe before, and keypoints come in order of their counter row. The window
  // memory's retention rule keeps every keypoint that enters the queue in the tile row
  // of the oldest one queued or in the two after it. The budget is off, so the cap
  // applies. Stripes of the proof are 64 rows high and the counter has 8 bits.
  localparam int unsigned REACH_ROWS = 96;  // three tile rows of the counter

  function automatic logic [2:0] tile_gap(input row_count_t row, input row_count_t oldest);
    return 3'(row >> 5) - 3'(oldest >> 5);
  endfunction

  row_count_t last_row_r;
  row_count_t last_first_r;
  dim_t       last_y_r;
  logic       last_valid_r;
  row_count_t push_row;
  row_count_t head_row;
  logic       take;

  assign take = i_push_valid && push_ready;
  assign push_row = i_first_row + row_count_t'(i_y);
  assign head_row = oldest_row;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) last_valid_r <= 1'b0;
    else if (take) begin
      last_valid_r <= 1'b1;
      last_row_r   <= push_row;
      last_first_r <= i_first_row;
      last_y_r     <= i_y;
    end
  end

  always_comb begin
    if (i_rst_n) begin
      assume (i_cap_en);
      assume (i_first_row[4:0] == '0);
      if (i_push_valid) begin
        assume (32'(i_y) < 64);
        if (reserve_valid) assume (tile_gap(push_row, head_row) <= 3'd2);
        if (last_valid_r) assume (32'(row_count_t'(push_row - last_row_r)) < REACH_ROWS);
        if (last_valid_r && (i_first_row != last_first_r))
          assume ((row_count_t'(i_first_row - last_row_r) != '0) &&
                  (32'(row_count_t'(i_first_row - last_row_r)) < REACH_ROWS));
        if (last_valid_r && reserve_valid)
          assume (row_count_t'(push_row - head_row) >= row_count_t'(last_row_r - head_row));
      end
    end
  end

  // The bound proof closes by induction with these invariants over the held entries,
  // from the output register through the FIFO to the push register: they are in
  // counter-row order within three tile rows of the oldest, a stripe's rows lie past
  // every row held before it, and no tile holds more entries than its count.
  localparam int unsigned KP_W = $bits(keypoint_t);
  localparam int unsigned HELD = DEPTH + 2;

  row_count_t [HELD-1:0]           entry_first;
  dim_t       [HELD-1:0]           entry_x;
  dim_t       [HELD-1:0]           entry_y;
  row_count_t [HELD-1:0]           entry_rel;
  logic       [HELD-1:0][HELD-1:0] same_tile;
  int                              entries;
  int                              fifo_entries;

  always_comb begin
    keypoint_t entry_kp;
    logic [ROW_COUNT_W+KP_W-1:0] entry;
    fifo_entries = int'(u_queue.count);
    entries = 0;
    entry_first = '0;
    entry_x = '0;
    entry_y = '0;
    if (u_queue.out_valid_r) begin
      entry_first[0] = u_queue.out_first_row_r;
      entry_x[0] = u_queue.out_kp_r.x_det;
      entry_y[0] = u_queue.out_kp_r.y_det;
      entries = 1;
    end
    for (int k = 0; k < DEPTH; k++) begin
      if (k < fifo_entries) begin
        entry = u_queue.u_fifo.g_flops.mem[(int'(u_queue.u_fifo.g_flops.rd_ptr_r)+k)%DEPTH];
        entry_kp = entry[KP_W-1:0];
        entry_first[entries] = entry[ROW_COUNT_W+KP_W-1:KP_W];
        entry_x[entries] = entry_kp.x_det;
        entry_y[entries] = entry_kp.y_det;
        entries++;
      end
    end
    if (u_queue.push_r) begin
      entry_first[entries] = u_queue.push_first_row_r;
      entry_x[entries] = u_queue.push_kp_r.x_det;
      entry_y[entries] = u_queue.push_kp_r.y_det;
      entries++;
    end
    for (int k = 0; k < HELD; k++) begin
      entry_rel[k] = entry_first[k] + row_count_t'(entry_y[k]) - head_row;
    end
    for (int k = 0; k < HELD; k++) begin
      for (int j = 0; j < HELD; j++) begin
        same_tile[k][j] = (entry_first[k] == entry_first[j]) &&
            ((entry_y[k] >> 5) == (entry_y[j] >> 5)) && ((entry_x[k] >> 6) == (entry_x[j] >> 6));
      end
    end
  end

  always_comb begin
    if (i_rst_n && !init_r && !i_flush) begin
      assert (int'(u_queue.u_fifo.g_flops.wr_ptr_r) ==
              (int'(u_queue.u_fifo.g_flops.rd_ptr_r) + fifo_entries) % DEPTH);
      assert (!u_queue.push_r || (u_queue.push_first_row_r + row_count_t'(u_queue.push_kp_r.y_det)
              == last_row_r));
      assert (u_queue.row_valid_r == last_valid_r);
      if (last_valid_r) begin
        assert (u_queue.row_base_r == last_first_r);
        assert (u_queue.tile_row_r == 7'(last_y_r >> 5));
        assert (last_row_r == last_first_r + row_count_t'(last_y_r));
        assert (32'(last_y_r) < 64);
        assert (last_first_r[4:0] == '0);
        if (entries != 0) begin
          assert (tile_gap(last_row_r, head_row) <= 3'd2);
          assert (32'(row_count_t'(last_row_r - head_row)) < REACH_ROWS);
          assert (row_count_t'(last_row_r - head_row) >= entry_rel[entries-1]);
        end
      end else begin
        assert (entries == 0);
      end
      for (int k = 0; k < HELD; k++) begin
        if (k < entries) begin
          int tile_entries;
          assert (entry_first[k][4:0] == '0);
          assert ((32'(entry_y[k]) < 64) && (32'(entry_x[k]) < COLS * TILE_W));
          assert (tile_gap(entry_first[k] + row_count_t'(entry_y[k]), head_row) <= 3'd2);
          assert (32'(entry_rel[k]) < REACH_ROWS);
          if (k > 0) assert (entry_rel[k] >= entry_rel[k-1]);
          if (last_valid_r && (last_first_r != entry_first[k])) begin
            assert (row_count_t'(last_first_r - head_row) > entry_rel[k]);
            assert (row_count_t'(last_first_r - head_row) <= row_count_t'(last_row_r - head_row));
          end
          tile_entries = 0;
          for (int j = 0; j < HELD; j++) begin
            if (j < entries) begin
              tile_entries += int'(same_tile[k][j]);
              if (j > k && (entry_first[j] != entry_first[k])) begin
                assert (row_count_t'(entry_first[j] - head_row) > entry_rel[k]);
                assert (row_count_t'(entry_first[j] - head_row) <= entry_rel[j]);
              end
            end
          end
          assert (tile_entries <= int'(CAP));
          if (last_valid_r && (entry_first[k] == last_first_r) &&
              ((entry_y[k] >> 5) == (last_y_r >> 5)))
            assert (tile_entries <= int'(u_queue.tile_count_r[entry_x[k]>>6]));
        end
      end
    end
  end

  // Entries counted by counter tile row (modulo 4) and column. The row three after the
  // head's holds none, which bounds the count.
  localparam int unsigned CELLS = 4 * COLS;

  logic [CELLS-1:0][4:0] cell_count;
  int                    cell_sum;
  logic [      1:0]      head_tile;

  always_comb begin
    head_tile  = 2'(head_row >> 5);
    cell_count = '0;
    for (int k = 0; k < HELD; k++) begin
      if (k < entries) begin
        cell_count[int'(2'((entry_first[k] + row_count_t'(entry_y[k])) >> 5)) * COLS +
            int'(entry_x[k] >> 6)] += 5'd1;
      end
    end
    cell_sum = 0;
    for (int place = 0; place < CELLS; place++) cell_sum += int'(cell_count[place]);
  end

  always_comb begin
    if (i_rst_n && !init_r && !i_flush) begin
      assert (cell_sum == entries);
      for (int place = 0; place < CELLS; place++) begin
        assert (32'(cell_count[place]) <= CAP);
        if (place / COLS == int'(2'(head_tile + 2'd3))) assert (cell_count[place] == '0);
      end
      for (int k = 0; k < HELD; k++) begin
        for (int j = 0; j < HELD; j++) begin
          if ((k < entries) && (j < entries) &&
              (((entry_first[k] + row_count_t'(entry_y[k])) >> 5) ==
               ((entry_first[j] + row_count_t'(entry_y[j])) >> 5)))
            assert (entry_first[k] == entry_first[j]);
        end
      end
    end
  end
`endif

endmodule
