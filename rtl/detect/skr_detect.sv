// DoG rows, systolic extremum window and candidate snapshots of one octave pass.
module skr_detect
  import skr_pkg::*;
  import skr_detect_pkg::*;
(
    input  logic               i_clk,
    input  logic               i_rst_n,
    input  logic               i_flush,
    input  logic               i_freeze,
    input  dim_t               i_frame_w,
    input  dim_t               i_frame_h,
    input  logic        [ 1:0] i_octave,
    input  logic        [15:0] i_contrast,
    input  logic               i_g_valid,
    input  gauss_pair_t        i_g,
    output logic               o_freeze_req,
    output logic               o_cand_pulse,
    output logic               o_idle,
    output logic               o_cand_valid,
    output cand_t              o_cand,
    input  logic               i_cand_ready
);

  // Window positions in stored pairs. The pair at TEST_POS is compared, flags are known
  // from FLAG_POS on and the pair at CAPTURE_POS is captured. FLAG_POS lies FREEZE_LAT + 1
  // shifts ahead of CAPTURE_POS, which covers the request flop and the freeze latency.
  localparam int unsigned TEST_POS = 1;
  localparam int unsigned FLAG_POS = TEST_POS + 1;
  localparam int unsigned CAPTURE_POS = FLAG_POS + FREEZE_LAT + 1;
  localparam int unsigned WIN_LEN = CAPTURE_POS + 2;
  localparam int unsigned FLAGGED = CAPTURE_POS - FLAG_POS - 1;  // flag registers between
  localparam int unsigned ROW_FIRST = BORDER + 2;  // live row of the first tested row
  localparam int unsigned QUEUE_DEPTH = 64;
  localparam int unsigned QUEUE_ROOM = 8;

  logic advance;
  logic shift;

  assign advance = !i_freeze;

  // PASS SETTINGS
  pos_t row_last_r;  // last live row of a tested row, H_o - 4
  pos_t col_last_r;  // last column that can hold a candidate, W_o - 6
  dog_t contrast_hi_r;
  dog_t contrast_lo_r;
  logic [1:0] octave_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      row_last_r    <= '0;
      col_last_r    <= '0;
      contrast_hi_r <= '0;
      contrast_lo_r <= '0;
      octave_r      <= '0;
    end else begin
      row_last_r    <= pos_t'(i_frame_h) - pos_t'(BORDER - 1);
      col_last_r    <= pos_t'(i_frame_w) - pos_t'(BORDER + 1);
      contrast_hi_r <= dog_t'({1'b0, i_contrast} >> 1);
      contrast_lo_r <= -dog_t'({1'b0, i_contrast} >> 1);
      octave_r      <= i_octave;
    end
  end

  // DOG STAGE
  logic in_store;
  logic in_edge;
  pos_t in_offset;
  dog_row_pair_t in_dog;

  // The interior pairs fill a power-of-two line buffer and the two pairs beyond it a small one.
  assign in_offset = pos_t'(i_g.col) - pos_t'(i_g.x0);
  assign in_store  = (in_offset >= -pos_t'(NUM_LANES)) && (pos_t'(i_g.col) <= pos_t'(i_g.xe));
  assign in_edge   = (in_offset < 0) || (pos_t'(i_g.col) == pos_t'(i_g.xe));

  always_comb begin
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      for (int level = 0; level < NUM_DOG; level++) begin
        in_dog[lane][level] = dog_t'({1'b0, i_g.g[level+1][lane]}) -
            dog_t'({1'b0, i_g.g[level][lane]});
      end
    end
  end

  logic dog_valid_r;
  logic dog_store_r;
  logic dog_edge_r;
  logic [LINE_ADDR_W-1:0] dog_addr_r;
  logic dog_edge_addr_r;
  dog_row_pair_t dog_live_r;
  row_t dog_row_r;
  col_t dog_col_r;
  dim_t dog_x0_r;
  dim_t dog_xe_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      dog_valid_r <= 1'b0;
      dog_store_r <= 1'b0;
    end else if (advance) begin
      dog_valid_r <= i_g_valid;
      dog_store_r <= in_store;
    end
  end

  always_ff @(posedge i_clk) begin
    if (advance) begin
      dog_edge_r <= in_edge;
      dog_addr_r <= in_offset[LINE_ADDR_W:1];
      dog_edge_addr_r <= (in_offset >= 0);
      dog_live_r <= in_dog;
      dog_row_r <= i_g.row;
      dog_col_r <= i_g.col;
      dog_x0_r <= i_g.x0;
      dog_xe_r <= i_g.xe;
    end
  end

  // POSITION TESTS
  // Line buffer slot j holds row r - 4 + j, which belongs to the previous stripe while r < 4 - j.
  logic row_ok;
  logic [NUM_LANES-1:0] col_ok;
  logic [STORED_ROWS-1:0] slot_keep;

  assign row_ok = (pos_t'(dog_row_r) >= pos_t'(ROW_FIRST)) && (pos_t'(dog_row_r) <= row_last_r);

  always_comb begin
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      automatic pos_t x = pos_t'(dog_col_r) + pos_t'(lane);
      col_ok[lane] = (x >= pos_t'(dog_x0_r)) && (x < pos_t'(dog_xe_r)) &&
          (x >= pos_t'(BORDER)) && (x <= col_last_r);
    end
    for (int slot = 0; slot < STORED_ROWS; slot++) begin
      slot_keep[slot] = (pos_t'(dog_row_r) >= pos_t'(STORED_ROWS - slot));
    end
  end

  // LINE BUFFER
  logic line_rd_en;
  logic line_wr_en;
  logic edge_rd_en;
  logic edge_wr_en;
  dog_line_t line_rd_data;
  dog_line_t edge_rd_data;
  dog_line_t stored_data;
  dog_line_t line_wr_data;

  assign line_rd_en = advance && dog_valid_r && dog_store_r && !dog_edge_r;
  assign edge_rd_en = advance && dog_valid_r && dog_store_r && dog_edge_r;

  logic col_valid_r;
  logic [NUM_LANES-1:0] col_test_r;
  logic [STORED_ROWS-1:0] col_keep_r;
  logic col_edge_r;
  logic [LINE_ADDR_W-1:0] col_addr_r;
  logic col_edge_addr_r;
  dog_row_pair_t col_live_r;
  row_t col_row_r;
  col_t col_col_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      col_valid_r <= 1'b0;
      col_test_r  <= '0;
    end else if (advance) begin
      col_valid_r <= dog_valid_r && dog_store_r;
      col_test_r  <= (dog_valid_r && dog_store_r && row_ok) ? col_ok : '0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (advance) begin
      col_keep_r <= slot_keep;
      col_edge_r <= dog_edge_r;
      col_addr_r <= dog_addr_r;
      col_edge_addr_r <= dog_edge_addr_r;
      col_live_r <= dog_live_r;
      col_row_r <= dog_row_r;
      col_col_r <= dog_col_r;
    end
  end

  skr_ram_1r1w #(
      .DEPTH(LINE_PAIRS),
      .WIDTH($bits(dog_line_t))
  ) u_line (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_rd_en  (line_rd_en),
      .i_rd_addr(dog_addr_r),
      .o_rd_data(line_rd_data),
      .i_wr_en  (line_wr_en),
      .i_wr_addr(col_addr_r),
      .i_wr_data(line_wr_data)
  );

  skr_ram_1r1w #(
      .DEPTH(EDGE_PAIRS),
      .WIDTH($bits(dog_line_t))
  ) u_edge (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_rd_en  (edge_rd_en),
      .i_rd_addr(dog_edge_addr_r),
      .o_rd_data(edge_rd_data),
      .i_wr_en  (edge_wr_en),
      .i_wr_addr(col_edge_addr_r),
      .i_wr_data(line_wr_data)
  );

  assign stored_data = col_edge_r ? edge_rd_data : line_rd_data;

  // COLUMN STAGE
  dog_pair_t col_pair;

  always_comb begin
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      for (int level = 0; level < NUM_DOG; level++) begin
        for (int slot = 0; slot < STORED_ROWS; slot++) begin
          col_pair[lane][level][slot] = col_keep_r[slot] ? stored_data[lane][level][slot] : '0;
        end
        col_pair[lane][level][STORED_ROWS] = col_live_r[lane][level];
        for (int slot = 0; slot < STORED_ROWS; slot++) begin
          line_wr_data[lane][level][slot] = col_pair[lane][level][slot+1];
        end
      end
    end
  end

  assign line_wr_en = advance && col_valid_r && !col_edge_r;
  assign edge_wr_en = advance && col_valid_r && col_edge_r;
  assign shift = advance && col_valid_r;

  // WINDOW
  // The window moves one stored pair per shift and holds through bubbles and freezes.
  dog_pair_t win_pair_r[WIN_LEN];
  row_t win_row_r[WIN_LEN];  // tested row
  col_t win_col_r[WIN_LEN];  // column of lane 0
  logic [NUM_LANES-1:0] win_test_r[TEST_POS+1];

  always_ff @(posedge i_clk) begin
    if (shift) begin
      win_pair_r[0] <= col_pair;
      win_row_r[0]  <= col_row_r - row_t'(2);
      win_col_r[0]  <= col_col_r;
      for (int pos = 1; pos < WIN_LEN; pos++) begin
        win_pair_r[pos] <= win_pair_r[pos-1];
        win_row_r[pos]  <= win_row_r[pos-1];
        win_col_r[pos]  <= win_col_r[pos-1];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      for (int pos = 0; pos <= TEST_POS; pos++) win_test_r[pos] <= '0;
    end else if (shift) begin
      win_test_r[0] <= col_test_r;
      for (int pos = 1; pos <= TEST_POS; pos++) win_test_r[pos] <= win_test_r[pos-1];
    end
  end

  // EXTREMUM TESTS
  dog_stack_t [TEST_COLS-1:0] test_cols;
  cand_mask_t test_qual;
  col_mask_t [NUM_CANDS-1:0] test_above;
  col_mask_t [NUM_CANDS-1:0] test_below;

  assign test_cols = {
    win_pair_r[TEST_POS-1][0],
    win_pair_r[TEST_POS][1],
    win_pair_r[TEST_POS][0],
    win_pair_r[TEST_POS+1][1]
  };

  skr_extremum u_extremum (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_flush      (i_flush),
      .i_shift      (shift),
      .i_window     (test_cols),
      .i_test       (win_test_r[TEST_POS]),
      .i_contrast_hi(contrast_hi_r),
      .i_contrast_lo(contrast_lo_r),
      .o_qual       (test_qual),
      .o_above      (test_above),
      .o_below      (test_below)
  );

  // FLAGS AND CAPTURE ORDER
  cand_mask_t flag_first;
  cand_mask_t pend;
  cand_mask_t cap_sel;
  logic cap_write;
  logic flags_held;
  logic queue_space;
  logic queue_room_low;
  cand_t cap_cand;
  dog_stack_t [BOX_COLS-1:0] cap_cols;

  always_comb begin
    for (int cand = 0; cand < NUM_CANDS; cand++) begin
      flag_first[cand] = test_qual[cand] && ((&test_above[cand]) || (&test_below[cand]));
    end
  end

  skr_capture_ctrl #(
      .FLAGGED(FLAGGED)
  ) u_capture (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_flush         (i_flush),
      .i_freeze        (i_freeze),
      .i_shift         (shift),
      .i_flags         (flag_first),
      .i_queue_space   (queue_space),
      .i_queue_room_low(queue_room_low),
      .o_pend          (pend),
      .o_sel           (cap_sel),
      .o_write         (cap_write),
      .o_flags_held    (flags_held),
      .o_freeze_req    (o_freeze_req)
  );

  // SNAPSHOT
  assign cap_cols = {
    win_pair_r[CAPTURE_POS-1][1],
    win_pair_r[CAPTURE_POS-1][0],
    win_pair_r[CAPTURE_POS][1],
    win_pair_r[CAPTURE_POS][0],
    win_pair_r[CAPTURE_POS+1][1],
    win_pair_r[CAPTURE_POS+1][0]
  };

  always_comb begin
    cap_cand = '0;
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      for (int mid = 0; mid < MID_LEVELS; mid++) begin
        if (cap_sel[lane*MID_LEVELS+mid]) begin
          cap_cand.level = 2'(mid + 1);
          cap_cand.x = dim_t'(win_col_r[CAPTURE_POS]) + dim_t'(lane);
          for (int box_level = 0; box_level < BOX; box_level++) begin
            if (mid + box_level >= 1 && mid + box_level <= NUM_DOG) begin
              for (int box_row = 0; box_row < BOX; box_row++) begin
                for (int box_col = 0; box_col < BOX; box_col++) begin
                  cap_cand.box[box_level][box_row][box_col] =
                      cap_cols[lane+box_col][mid+box_level-1][box_row];
                end
              end
            end
          end
        end
      end
    end
    cap_cand.octave = octave_r;
    cap_cand.y = dim_t'(win_row_r[CAPTURE_POS]);
  end

  // CANDIDATE QUEUE
  logic queue_empty;

  skr_cand_queue #(
      .DEPTH(QUEUE_DEPTH),
      .ROOM (QUEUE_ROOM)
  ) u_queue (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_flush     (i_flush),
      .i_push      (cap_write),
      .i_cand      (cap_cand),
      .o_space     (queue_space),
      .o_room_low  (queue_room_low),
      .o_empty     (queue_empty),
      .o_cand_valid(o_cand_valid),
      .i_cand_ready(i_cand_ready),
      .o_cand      (o_cand)
  );

  logic cand_pulse_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) cand_pulse_r <= 1'b0;
    else cand_pulse_r <= cap_write;
  end

  assign o_cand_pulse = cand_pulse_r;

  // IDLE
  logic flags_clear;

  always_comb begin
    flags_clear = (pend == '0) && (test_qual == '0) && !flags_held;
    for (int pos = 0; pos <= TEST_POS; pos++) flags_clear &= (win_test_r[pos] == '0);
  end

  assign o_idle = !dog_valid_r && !col_valid_r && flags_clear && queue_empty;

  // ASSERTIONS
`ifndef SYNTHESIS
  a_capture_level :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
      cap_write |-> (cap_cand.level != 2'd0))
  else $error("skr_detect: captured level 0");

  a_test_window_row :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
      (win_test_r[TEST_POS] != '0) |->
      (win_row_r[TEST_POS-1] == win_row_r[TEST_POS]) &&
      (win_row_r[TEST_POS+1] == win_row_r[TEST_POS]) &&
      (win_col_r[TEST_POS-1] == win_col_r[TEST_POS] + col_t'(NUM_LANES)) &&
      (win_col_r[TEST_POS+1] == win_col_r[TEST_POS] - col_t'(NUM_LANES)))
  else $error("skr_detect: tested window spans two rows");

  a_capture_window_row :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
      (pend != '0) |->
      (win_row_r[CAPTURE_POS-1] == win_row_r[CAPTURE_POS]) &&
      (win_row_r[CAPTURE_POS+1] == win_row_r[CAPTURE_POS]) &&
      (win_col_r[CAPTURE_POS-1] == win_col_r[CAPTURE_POS] + col_t'(NUM_LANES)) &&
      (win_col_r[CAPTURE_POS+1] == win_col_r[CAPTURE_POS] - col_t'(NUM_LANES)))
  else $error("skr_detect: captured window spans two rows");

  a_interior_pair :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
      advance && i_g_valid && in_store && !in_edge |->
      (in_offset >= 0) && (in_offset < pos_t'(NUM_LANES * LINE_PAIRS)))
  else $error("skr_detect: interior pair outside the line buffer");

  logic [NUM_LANES+1:0] front_flags;

  assign front_flags = {dog_valid_r, col_valid_r, win_test_r[0]};

  a_frozen_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
      i_freeze && i_rst_n && !i_flush |=> $stable(
      front_flags
  ))
  else $error("skr_detect: front register moved while frozen");

  a_row_start :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
      advance && i_g_valid && i_g.sol |-> pos_t'(i_g.col) == pos_t'(i_g.x0) - pos_t'(GAUSS_MARGIN))
  else $error("skr_detect: row does not start at x0 - 40");

  a_row_end :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
      advance && i_g_valid && i_g.eol |->
      pos_t'(i_g.col) == pos_t'(i_g.xe) + pos_t'(GAUSS_MARGIN - NUM_LANES))
  else $error("skr_detect: row does not end at xe + 39");

  a_stripe_markers :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
      advance && i_g_valid |-> (!i_g.sos || (i_g.sol && i_g.row == '0)) && (!i_g.eos || i_g.eol))
  else $error("skr_detect: stripe marker off a row boundary");

  a_even_column :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
      advance && i_g_valid |-> !i_g.col[0])
  else $error("skr_detect: lane 0 at an odd column");
`endif

endmodule
