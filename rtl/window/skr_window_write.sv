// Window memory intake: staging of even rows, quad forming, row counters and the retention freeze.
module skr_window_write
  import skr_pkg::*;
  import skr_window_pkg::*;
(
    input  logic        i_clk,
    input  logic        i_rst_n,
    input  logic        i_flush,
    input  logic        i_freeze,
    input  dim_t        i_frame_h,
    input  logic        i_g_valid,
    // Scales 0, 4 and 5 are not stored.
    /* verilator lint_off UNUSEDSIGNAL */
    input  gauss_pair_t i_g,
    /* verilator lint_on UNUSEDSIGNAL */
    input  row_count_t  i_oldest_row,
    input  logic        i_drained,        // no queued quad of the finished pair is left
    output logic        o_quad_valid,
    output bank_t       o_quad_bank,
    output quad_write_t o_quad,
    output logic        o_drain_pending,
    output logic        o_drain_odd,
    output pair_count_t o_newest_pair,
    output slot_t       o_newest_slot,
    input  slot_t       i_x0_slot,
    output dim_t        o_x0,
    output row_count_t  o_newest_row,
    output row_count_t  o_first_row,
    output logic        o_freeze_req,
    output logic        o_busy
);

  localparam int unsigned STORED_SCALE = 1;  // G1 is level 0 of a quad
  localparam int unsigned PAIR_STEP_MASK = STRIPE_PAIR_STEP - 1;
  localparam int unsigned LOOKAHEAD = 3;  // pairs that can still arrive after a request
  localparam int unsigned COL_COUNT_W = QUAD_COL_W + 1;
  localparam row_count_t RETAIN = row_count_t'(WIN_ROWS - 1);

  // INTAKE
  logic        take;
  logic        write_row;
  logic        last_row;
  logic        stage_even;
  level_pair_t pair_pix;
  quad_col_t   col_count_r;
  quad_col_t   quad_col;
  dim_t        row_y;
  dim_t        last_y;
  dim_t        last_y_r;

  assign take = i_g_valid && !i_freeze;
  assign row_y = dim_t'(i_g.row);
  assign last_y = last_y_r;
  assign last_row = (row_y == last_y);
  assign write_row = row_y[0] || last_row;
  assign stage_even = take && !write_row;
  assign quad_col = i_g.sol ? '0 : col_count_r;

  for (genvar level = 0; level < NUM_LEVELS; level++) begin : g_level_pix
    assign pair_pix[level] = i_g.g[STORED_SCALE+level];
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) col_count_r <= '0;
    else if (take) col_count_r <= quad_col + 1'b1;
  end

  // The octave height holds through a pass, so its last row is taken from a flop.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) last_y_r <= '0;
    else last_y_r <= i_frame_h - 1'b1;
  end

  // STRIPE AND PAIR COUNTERS
  // next_pair_r is the pair that the rows in flight fill. A stripe starts on the
  // next multiple of 16 pairs, and its slot moves on by the pairs skipped.
  pair_count_t              next_pair_r;
  slot_t                    next_slot_r;
  pair_count_t              pair_now;
  slot_t                    slot_now;
  pair_count_t              stripe_pair;
  slot_t                    stripe_slot;
  logic        [  SLOT_W:0] skip_sum;
  logic        [BANK_W-1:0] skip;
  row_count_t               first_row_r;
  logic                     pair_done;

  assign skip = BANK_W'(-next_pair_r) & BANK_W'(PAIR_STEP_MASK);
  assign stripe_pair = next_pair_r + PAIR_COUNT_W'(skip);
  assign skip_sum = {1'b0, next_slot_r} + (SLOT_W + 1)'(skip);
  assign stripe_slot = (skip_sum >= (SLOT_W + 1)'(NUM_SLOTS)) ?
      SLOT_W'(skip_sum - (SLOT_W + 1)'(NUM_SLOTS)) : SLOT_W'(skip_sum);
  assign pair_now = i_g.sos ? stripe_pair : next_pair_r;
  assign slot_now = i_g.sos ? stripe_slot : next_slot_r;
  assign pair_done = take && write_row && i_g.eol;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      next_pair_r <= '0;
      next_slot_r <= '0;
      first_row_r <= '0;
    end else if (take) begin
      if (pair_done) begin
        next_pair_r <= pair_now + 1'b1;
        next_slot_r <= (slot_now == slot_t'(NUM_SLOTS - 1)) ? '0 : slot_now + 1'b1;
      end else begin
        next_pair_r <= pair_now;
        next_slot_r <= slot_now;
      end
      if (i_g.sos) first_row_r <= {stripe_pair, 1'b0};
    end
  end

  assign o_first_row = first_row_r;

  // STAGING
  level_pair_t staged_pix;

  skr_ram_sp #(
      .DEPTH(QUAD_COLS),
      .WIDTH($bits(level_pair_t))
  ) u_staging (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_en   (take && (stage_even || row_y[0])),
      .i_we   (stage_even),
      .i_addr (quad_col),
      .i_wdata(pair_pix),
      .o_rdata(staged_pix)
  );

  // QUAD FORMING
  // An odd row meets its even row from staging. The last row of an odd-height
  // stripe stands in for the missing row below it.
  logic                          form_valid_r;
  logic                          form_copy_r;
  logic                          form_first_r;
  logic                          form_last_r;
  quad_col_t                     form_col_r;
  slot_t                         form_slot_r;
  pair_count_t                   form_pair_r;
  dim_t                          form_x0_r;
  level_pair_t                   form_pix_r;
  level_pair_t                   upper_pix;
  logic        [BANK_ADDR_W-1:0] slot_base;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) form_valid_r <= 1'b0;
    else form_valid_r <= take && write_row;
  end

  always_ff @(posedge i_clk) begin
    if (take && write_row) begin
      form_copy_r  <= !row_y[0];
      form_first_r <= i_g.sol;
      form_last_r  <= i_g.eol;
      form_col_r   <= quad_col;
      form_slot_r  <= slot_now;
      form_pair_r  <= pair_now;
      form_x0_r    <= i_g.x0;
      form_pix_r   <= pair_pix;
    end
  end

  assign upper_pix = form_copy_r ? form_pix_r : staged_pix;
  assign slot_base = BANK_ADDR_W'(form_slot_r) * BANK_ADDR_W'(SLOT_WORDS);

  always_comb begin
    for (int level = 0; level < NUM_LEVELS; level++) begin
      o_quad.data[level][0] = upper_pix[level][0];
      o_quad.data[level][1] = upper_pix[level][1];
      o_quad.data[level][2] = form_pix_r[level][0];
      o_quad.data[level][3] = form_pix_r[level][1];
    end
  end

  assign o_quad_valid = form_valid_r;
  assign o_quad_bank = bank_t'(form_col_r) + bank_t'({form_slot_r, 2'b00});
  assign o_quad.addr = slot_base + BANK_ADDR_W'(form_col_r[QUAD_COL_W-1:BANK_W]);
  assign o_quad.pair_odd = form_pair_r[0];

  // STRIPE ORIGIN OF EACH SLOT
  dim_t slot_x0_r[NUM_SLOTS];

  always_ff @(posedge i_clk) begin
    if (form_valid_r && form_first_r) slot_x0_r[form_slot_r] <= form_x0_r;
  end

  // Forty slots leave 24 numbers of the slot field unused, so the slot is
  // picked by compare and an unused number reads as zero.
  always_comb begin
    o_x0 = '0;
    for (int unsigned slot = 0; slot < NUM_SLOTS; slot++) begin
      if (i_x0_slot == SLOT_W'(slot)) o_x0 = slot_x0_r[slot];
    end
  end

  // NEWEST COMPLETE PAIR
  // A pair counts as stored once its last quad has left the write queues.
  logic        drain_pending_r;
  pair_count_t drain_pair_r;
  slot_t       drain_slot_r;
  pair_count_t newest_pair_r;
  slot_t       newest_slot_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      drain_pending_r <= 1'b0;
      newest_pair_r   <= '1;
      newest_slot_r   <= slot_t'(NUM_SLOTS - 1);
    end else begin
      if (form_valid_r && form_last_r) drain_pending_r <= 1'b1;
      else if (drain_pending_r && i_drained) drain_pending_r <= 1'b0;
      if (drain_pending_r && i_drained) begin
        newest_pair_r <= drain_pair_r;
        newest_slot_r <= drain_slot_r;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (form_valid_r && form_last_r) begin
      drain_pair_r <= form_pair_r;
      drain_slot_r <= form_slot_r;
    end
  end

  assign o_drain_pending = drain_pending_r;
  assign o_drain_odd = drain_pair_r[0];
  assign o_newest_pair = newest_pair_r;
  assign o_newest_slot = newest_slot_r;
  assign o_newest_row = {newest_pair_r, 1'b1};

  // RETENTION FREEZE
  // The next pairs to arrive are tracked by row and by how many remain in it.
  // The request must cover every pair that can still arrive before the freeze
  // lands, so it looks LOOKAHEAD + 1 pairs ahead.
  dim_t                          ahead_row_r;
  pair_count_t                   ahead_pair_r;
  logic        [COL_COUNT_W-1:0] ahead_left_r;
  logic        [COL_COUNT_W-1:0] row_pairs_r;
  logic                          ahead_fresh_r;  // row length of the next stripe unknown
  logic        [COL_COUNT_W-1:0] row_pairs;
  dim_t                          width;
  logic                          freeze_req_r;
  logic                          next_near;
  dim_t                          next_row;
  pair_count_t                   next_pair;
  logic                          blocked_here;
  logic                          blocked_next;

  assign width = i_g.xe - i_g.x0;
  assign row_pairs = COL_COUNT_W'(width >> 1) + COL_COUNT_W'(GAUSS_MARGIN);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      ahead_row_r   <= '0;
      ahead_pair_r  <= '0;
      ahead_left_r  <= '0;
      row_pairs_r   <= '0;
      ahead_fresh_r <= 1'b1;
    end else if (take) begin
      if (i_g.sol) row_pairs_r <= row_pairs;
      if (i_g.eol && i_g.eos) begin
        ahead_row_r <= '0;
        ahead_pair_r  <= (pair_now + PAIR_COUNT_W'(PAIR_STEP_MASK + 1)) & ~PAIR_COUNT_W'(PAIR_STEP_MASK);
        ahead_fresh_r <= 1'b1;
      end else if (i_g.eol) begin
        ahead_row_r   <= row_y + 1'b1;
        ahead_pair_r  <= pair_now + PAIR_COUNT_W'(row_y[0]);
        ahead_left_r  <= i_g.sol ? row_pairs : row_pairs_r;
        ahead_fresh_r <= 1'b0;
      end else begin
        ahead_row_r   <= row_y;
        ahead_pair_r  <= pair_now;
        ahead_left_r  <= (i_g.sol ? row_pairs : ahead_left_r) - 1'b1;
        ahead_fresh_r <= 1'b0;
      end
    end
  end

  function automatic logic overwrites_needed(input pair_count_t pair, input row_count_t oldest);
    row_count_t gap;
    gap = {pair, 1'b0} - RETAIN - oldest;
    return !gap[ROW_COUNT_W-1];
  endfunction

  assign next_row = ahead_row_r + 1'b1;
  assign next_pair = ahead_pair_r + PAIR_COUNT_W'(ahead_row_r[0]);
  assign next_near = !ahead_fresh_r && (ahead_left_r <= COL_COUNT_W'(LOOKAHEAD)) &&
      (ahead_row_r != last_y);
  assign blocked_here = (ahead_row_r[0] || ahead_row_r == last_y) && overwrites_needed(
      ahead_pair_r, i_oldest_row
  );
  assign blocked_next = next_near && (next_row[0] || next_row == last_y) && overwrites_needed(
      next_pair, i_oldest_row
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) freeze_req_r <= 1'b0;
    else freeze_req_r <= blocked_here || blocked_next;
  end

  assign o_freeze_req = freeze_req_r;
  assign o_busy = form_valid_r || drain_pending_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  a_stripe_start :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
      take && i_g.sos |-> i_g.sol && i_g.row == '0)
  else $error("skr_window_write: a stripe must start at row 0");

  a_column_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
      take |-> i_g.col == col_t'(i_g.x0) - col_t'(GAUSS_MARGIN) + col_t'({quad_col, 1'b0}))
  else $error("skr_window_write: pair out of column order");

  a_row_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
      take && !i_g.sos |-> row_y == ahead_row_r)
  else $error("skr_window_write: row out of order");

  a_retention :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
      form_valid_r |-> !overwrites_needed(
      form_pair_r, i_oldest_row
  ))
  else $error("skr_window_write: a needed row was overwritten");

  a_one_pair_draining :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
      form_valid_r && form_last_r |-> !drain_pending_r)
  else $error("skr_window_write: a pair finished while the previous one was still queued");

  a_stripe_base :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush) first_row_r[$clog2(
      STRIPE_ROW_STEP
  )-1:0] == '0)
  else $error("skr_window_write: stripe base is not a multiple of 32");
`endif

endmodule
