// Window read addressing: lattice points to clamped pixels, slots, quads and bank addresses.
module skr_window_read
  import skr_pkg::*;
  import skr_window_pkg::*;
(
    input  logic                                 i_clk,
    input  logic                                 i_rst_n,
    input  logic                                 i_flush,
    input  logic                                 i_hold,         // bank stage waits for a write
    input  dim_t                                 i_frame_w,
    input  dim_t                                 i_frame_h,
    input  logic                                 i_req_valid,
    input  logic                                 i_req_port,     // 1 for the orientation port
    input  win_req_t                             i_req,
    input  pair_count_t                          i_newest_pair,
    input  slot_t                                i_newest_slot,
    output slot_t                                o_x0_slot,
    input  dim_t                                 i_x0,
    output logic                                 o_busy,
    output logic                                 o_bank_valid,
    output logic                                 o_bank_port,
    output logic        [      LEVEL_W-1:0]      o_bank_level,
    output logic        [NUM_WIN_BANKS-1:0]      o_bank_mask,
    output bank_addr_t  [NUM_WIN_BANKS-1:0]      o_bank_addr,
    output bank_t       [     READ_PIX-1:0]      o_pix_bank,
    output logic        [     READ_PIX-1:0][1:0] o_pix_sub,
    output frac_t       [   WIN_POINTS-1:0]      o_frac_x,
    output frac_t       [   WIN_POINTS-1:0]      o_frac_y
);

  localparam int unsigned SUM_W = LATTICE_W + 1;
  localparam int unsigned ROUND_HALF = 128;
  localparam int unsigned COORDS = 2 * WIN_POINTS;  // x0 and x1 of every point

  logic advance;

  assign advance = !i_hold;

  // REQUEST
  logic r0_valid_r;
  logic r0_port_r;
  win_req_t r0_req_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) r0_valid_r <= 1'b0;
    else if (advance) r0_valid_r <= i_req_valid;
  end

  always_ff @(posedge i_clk) begin
    if (advance && i_req_valid) begin
      r0_port_r <= i_req_port;
      r0_req_r  <= i_req;
    end
  end

  // Q.8 POSITION
  logic r1_valid_r;
  logic r1_port_r;
  logic [LEVEL_W-1:0] r1_level_r;
  pair_count_t r1_first_pair_r;
  pos_int_t [WIN_POINTS-1:0] r1_int_x_r;
  pos_int_t [WIN_POINTS-1:0] r1_int_y_r;
  frac_t [WIN_POINTS-1:0] r1_frac_x_r;
  frac_t [WIN_POINTS-1:0] r1_frac_y_r;
  logic [WIN_POINTS-1:0][SUM_W-1:0] sum_x;
  logic [WIN_POINTS-1:0][SUM_W-1:0] sum_y;

  for (genvar point = 0; point < WIN_POINTS; point++) begin : g_round
    assign sum_x[point] = SUM_W'($signed(r0_req_r.px[point])) + SUM_W'(ROUND_HALF);
    assign sum_y[point] = SUM_W'($signed(r0_req_r.py[point])) + SUM_W'(ROUND_HALF);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) r1_valid_r <= 1'b0;
    else if (advance) r1_valid_r <= r0_valid_r;
  end

  always_ff @(posedge i_clk) begin
    if (advance && r0_valid_r) begin
      r1_port_r       <= r0_port_r;
      r1_level_r      <= r0_req_r.level;
      r1_first_pair_r <= r0_req_r.first_row[ROW_COUNT_W-1:1];
      for (int point = 0; point < WIN_POINTS; point++) begin
        r1_int_x_r[point]  <= pos_int_t'(sum_x[point][SUM_W-2:2*FRAC_W]);
        r1_int_y_r[point]  <= pos_int_t'(sum_y[point][SUM_W-2:2*FRAC_W]);
        r1_frac_x_r[point] <= sum_x[point][2*FRAC_W-1:FRAC_W];
        r1_frac_y_r[point] <= sum_y[point][2*FRAC_W-1:FRAC_W];
      end
    end
  end

  // CLAMP TO THE OCTAVE
  // Index 2 point + 1 is the second pixel of a point along the axis.
  logic r2_valid_r;
  logic r2_port_r;
  logic [LEVEL_W-1:0] r2_level_r;
  pair_count_t r2_first_pair_r;
  dim_t [COORDS-1:0] r2_x_r;
  dim_t [COORDS-1:0] r2_y_r;
  frac_t [WIN_POINTS-1:0] r2_frac_x_r;
  frac_t [WIN_POINTS-1:0] r2_frac_y_r;

  function automatic dim_t clamp_pos(input pos_int_t value, input dim_t size);
    if (value < 0) return '0;
    if (value >= $signed({2'b00, size})) return size - 1'b1;
    return dim_t'(value);
  endfunction

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) r2_valid_r <= 1'b0;
    else if (advance) r2_valid_r <= r1_valid_r;
  end

  always_ff @(posedge i_clk) begin
    if (advance && r1_valid_r) begin
      r2_port_r       <= r1_port_r;
      r2_level_r      <= r1_level_r;
      r2_first_pair_r <= r1_first_pair_r;
      r2_frac_x_r     <= r1_frac_x_r;
      r2_frac_y_r     <= r1_frac_y_r;
      for (int point = 0; point < WIN_POINTS; point++) begin
        r2_x_r[2*point]   <= clamp_pos(r1_int_x_r[point], i_frame_w);
        r2_x_r[2*point+1] <= clamp_pos(r1_int_x_r[point] + 1'b1, i_frame_w);
        r2_y_r[2*point]   <= clamp_pos(r1_int_y_r[point], i_frame_h);
        r2_y_r[2*point+1] <= clamp_pos(r1_int_y_r[point] + 1'b1, i_frame_h);
      end
    end
  end

  // SLOTS
  // A present row lies at most 39 pairs behind the newest complete pair, so
  // its slot follows from the newest one without a modulo.
  logic r3_valid_r;
  logic r3_port_r;
  logic [LEVEL_W-1:0] r3_level_r;
  dim_t [COORDS-1:0] r3_x_r;
  slot_t [COORDS-1:0] r3_slot_r;
  logic [COORDS-1:0] r3_row_odd_r;
  frac_t [WIN_POINTS-1:0] r3_frac_x_r;
  frac_t [WIN_POINTS-1:0] r3_frac_y_r;
  pair_count_t [COORDS-1:0] behind;
  slot_t [COORDS-1:0] slot;

  for (genvar coord = 0; coord < COORDS; coord++) begin : g_slot
    logic [SLOT_W:0] slot_diff;
    assign behind[coord] = i_newest_pair - r2_first_pair_r -
        PAIR_COUNT_W'(r2_y_r[coord][DIM_W-1:1]);
    assign slot_diff = {1'b0, i_newest_slot} - (SLOT_W + 1)'(behind[coord]);
    assign slot[coord] = slot_diff[SLOT_W] ? SLOT_W'(slot_diff + (SLOT_W + 1)'(NUM_SLOTS)) :
        SLOT_W'(slot_diff);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) r3_valid_r <= 1'b0;
    else if (advance) r3_valid_r <= r2_valid_r;
  end

  always_ff @(posedge i_clk) begin
    if (advance && r2_valid_r) begin
      r3_port_r   <= r2_port_r;
      r3_level_r  <= r2_level_r;
      r3_x_r      <= r2_x_r;
      r3_slot_r   <= slot;
      r3_frac_x_r <= r2_frac_x_r;
      r3_frac_y_r <= r2_frac_y_r;
      for (int coord = 0; coord < COORDS; coord++) begin
        r3_row_odd_r[coord] <= r2_y_r[coord][0];
      end
    end
  end

  // QUAD COLUMNS
  // Every row of a request lies in one stripe, so one slot gives its origin.
  logic r4_valid_r;
  logic r4_port_r;
  logic [LEVEL_W-1:0] r4_level_r;
  quad_col_t [COORDS-1:0] r4_col_r;
  logic [COORDS-1:0] r4_col_odd_r;
  slot_t [COORDS-1:0] r4_slot_r;
  logic [COORDS-1:0] r4_row_odd_r;
  frac_t [WIN_POINTS-1:0] r4_frac_x_r;
  frac_t [WIN_POINTS-1:0] r4_frac_y_r;
  logic [COORDS-1:0][DIM_W-1:0] local_x;

  assign o_x0_slot = r3_slot_r[0];

  for (genvar coord = 0; coord < COORDS; coord++) begin : g_local
    assign local_x[coord] = r3_x_r[coord] + DIM_W'(GAUSS_MARGIN) - i_x0;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) r4_valid_r <= 1'b0;
    else if (advance) r4_valid_r <= r3_valid_r;
  end

  always_ff @(posedge i_clk) begin
    if (advance && r3_valid_r) begin
      r4_port_r    <= r3_port_r;
      r4_level_r   <= r3_level_r;
      r4_slot_r    <= r3_slot_r;
      r4_row_odd_r <= r3_row_odd_r;
      r4_frac_x_r  <= r3_frac_x_r;
      r4_frac_y_r  <= r3_frac_y_r;
      for (int coord = 0; coord < COORDS; coord++) begin
        r4_col_r[coord]     <= quad_col_t'(local_x[coord][DIM_W-1:1]);
        r4_col_odd_r[coord] <= local_x[coord][0];
      end
    end
  end

  // BANKS AND ADDRESSES
  // Pixel 4 p + 2 r + c of point p takes column index 2 p + c and row index 2 p + r.
  logic r5_valid_r;
  logic r5_port_r;
  logic [LEVEL_W-1:0] r5_level_r;
  logic [NUM_WIN_BANKS-1:0] r5_mask_r;
  bank_addr_t [NUM_WIN_BANKS-1:0] r5_addr_r;
  bank_t [READ_PIX-1:0] r5_pix_bank_r;
  logic [READ_PIX-1:0][1:0] r5_pix_sub_r;
  frac_t [WIN_POINTS-1:0] r5_frac_x_r;
  frac_t [WIN_POINTS-1:0] r5_frac_y_r;
  bank_t [READ_PIX-1:0] pix_bank;
  bank_addr_t [READ_PIX-1:0] pix_addr;
  logic [READ_PIX-1:0][1:0] pix_sub;
  bank_addr_t [COORDS-1:0] row_base;
  logic [NUM_WIN_BANKS-1:0] bank_mask;
  bank_addr_t [NUM_WIN_BANKS-1:0] bank_addr;

  for (genvar coord = 0; coord < COORDS; coord++) begin : g_row_base
    assign row_base[coord] = BANK_ADDR_W'(r4_slot_r[coord]) * BANK_ADDR_W'(SLOT_WORDS);
  end

  for (genvar pix = 0; pix < READ_PIX; pix++) begin : g_pix
    localparam int unsigned COL = 2 * (pix / 4) + (pix % 2);
    localparam int unsigned ROW = 2 * (pix / 4) + ((pix / 2) % 2);
    assign pix_bank[pix] = bank_t'(r4_col_r[COL]) + bank_t'({r4_slot_r[ROW], 2'b00});
    assign pix_addr[pix] = row_base[ROW] + BANK_ADDR_W'(r4_col_r[COL][QUAD_COL_W-1:BANK_W]);
    assign pix_sub[pix]  = {r4_row_odd_r[ROW], r4_col_odd_r[COL]};
  end

  always_comb begin
    for (int bank = 0; bank < NUM_WIN_BANKS; bank++) begin
      bank_mask[bank] = 1'b0;
      bank_addr[bank] = '0;
      for (int pix = 0; pix < READ_PIX; pix++) begin
        if (pix_bank[pix] == bank_t'(bank)) begin
          bank_mask[bank] = 1'b1;
          bank_addr[bank] = bank_addr[bank] | pix_addr[pix];
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) r5_valid_r <= 1'b0;
    else if (advance) r5_valid_r <= r4_valid_r;
  end

  always_ff @(posedge i_clk) begin
    if (advance && r4_valid_r) begin
      r5_port_r     <= r4_port_r;
      r5_level_r    <= r4_level_r;
      r5_mask_r     <= bank_mask;
      r5_addr_r     <= bank_addr;
      r5_pix_bank_r <= pix_bank;
      r5_pix_sub_r  <= pix_sub;
      r5_frac_x_r   <= r4_frac_x_r;
      r5_frac_y_r   <= r4_frac_y_r;
    end
  end

  assign o_bank_valid = r5_valid_r;
  assign o_bank_port = r5_port_r;
  assign o_bank_level = r5_level_r;
  assign o_bank_mask = r5_mask_r;
  assign o_bank_addr = r5_addr_r;
  assign o_pix_bank = r5_pix_bank_r;
  assign o_pix_sub = r5_pix_sub_r;
  assign o_frac_x = r5_frac_x_r;
  assign o_frac_y = r5_frac_y_r;
  assign o_busy = r0_valid_r || r1_valid_r || r2_valid_r || r3_valid_r || r4_valid_r || r5_valid_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  a_first_row :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
      r0_valid_r |-> r0_req_r.first_row[$clog2(
      STRIPE_ROW_STEP
  )-1:0] == '0)
  else $error("skr_window_read: first row of a stripe is not a multiple of 32");

  a_level :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
      r0_valid_r |-> r0_req_r.level != 2'd0)
  else $error("skr_window_read: level outside 1 to 3");

  for (genvar coord = 0; coord < COORDS; coord++) begin : g_present
    a_row_present :
    assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
        r2_valid_r |-> behind[coord] < PAIR_COUNT_W'(NUM_SLOTS))
    else $error("skr_window_read: read of a row that is not stored");
  end

  for (genvar pix = 0; pix < READ_PIX; pix++) begin : g_footprint
    for (genvar other = pix + 1; other < READ_PIX; other++) begin : g_other
      a_one_quad_per_bank :
      assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
          r4_valid_r && pix_bank[pix] == pix_bank[other] |-> pix_addr[pix] == pix_addr[other])
      else $error("skr_window_read: footprint needs two quads of one bank");
    end
  end
`endif

endmodule
