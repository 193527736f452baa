// Trilinear votes of the descriptor cells into per-lane histograms, drained row by row.
module skr_desc_hist
  import skr_pkg::*;
  import skr_arith_pkg::*;
  import skr_kp_tables_pkg::*;
  import skr_desc_pkg::*;
(
    input  logic                      i_clk,
    input  logic                      i_rst_n,
    input  logic                      i_flush,
    // CELLS
    input  logic                      i_valid,
    input  mag_t        [  LANES-1:0] i_mag,
    input  angle_t      [  LANES-1:0] i_angle,
    input  cell_tag_t                 i_tag,
    // DRAIN INTO THE NORMALIZER
    input  logic        [SPATIAL-1:0] i_row_free,    // merged histogram row may be written
    output logic                      o_wr_valid,
    output step_t                     o_wr_step,
    output hist_group_t               o_wr_data,
    output logic        [        1:0] o_drain_job,   // jobs drained, modulo 4
    output logic        [        2:0] o_drain_rows,  // rows of that job already drained
    output logic                      o_idle
);

  localparam int unsigned SPAN_W = 6;  // 2 i - 3, signed
  localparam int unsigned BIN_FIELD_W = $clog2(ANGLE_BINS);
  localparam int unsigned SPATIAL_W = $clog2(SPATIAL);
  localparam int unsigned VOTE_SHIFT = 16;
  localparam int unsigned ANGLE_FRAC_SHIFT = FRAC_A_W;
  localparam int unsigned PRODUCT_W = MAG_W + WEIGHT_W;
  localparam int unsigned ROW_PART_W = VOTE_W + EIGHTHS_W;
  localparam int unsigned ROW_SPREAD_W = SPREAD_W + EIGHTHS_W;
  localparam int unsigned ROW_COUNT_W = 4;
  localparam int unsigned PAIR_W = LANE_ACC_W + 1;
  localparam group_t LAST_GROUP = group_t'(GROUPS - 1);
  localparam int unsigned LAST_ROW = SPATIAL - 1;

  typedef logic signed [SPAN_W-1:0] span_t;
  typedef logic [EIGHTHS_W-1:0] eighths_t;
  typedef logic [ROW_COUNT_W-1:0] row_count_t;

  // Spatial reach of a cell along one axis.
  typedef struct packed {
    logic signed [SPATIAL_W:0] first;  // bin of weight 8 - f, -1 to 3
    eighths_t                  frac;   // f, always odd
  } reach_t;

  typedef struct packed {
    logic last_row;  // last group of a group row
    logic last_job;  // last group of the job
  } mark_t;

  typedef struct packed {
    logic               valid;
    logic [ENTRY_W-1:0] entry;
    logic [PART_W-1:0]  value;
  } update_t;

  function automatic reach_t reach_of(logic [GROUP_W-1:0] index);
    span_t  span = span_t'({1'b0, index, 1'b0}) - span_t'(3);
    reach_t reach;
    reach.first = (SPATIAL_W + 1)'(span >>> 3);
    reach.frac  = span[EIGHTHS_W-1:0];
    return reach;
  endfunction

  // Row and column weights in eighths for offsets 0 and 1 from the first bin.
  function automatic eighths_t weight_of(eighths_t frac, logic offset);
    return offset ? frac : eighths_t'(4'd8 - {1'b0, frac});
  endfunction

  function automatic logic reach_valid(logic signed [SPATIAL_W:0] first, logic offset);
    logic signed [SPATIAL_W:0] bin = first + $signed({2'b00, offset});
    return bin >= 0 && bin <= $signed((SPATIAL_W + 1)'(LAST_ROW));
  endfunction

  // STAGE 1: CELL POSITION AND GAUSSIAN WEIGHT
  logic s1_valid_r;
  mark_t s1_mark_r;
  logic [LANES-1:0] s1_lane_r;
  mag_t [LANES-1:0] s1_mag_r;
  angle_t [LANES-1:0] s1_angle_r;
  logic [LANES-1:0][WEIGHT_W-1:0] s1_weight_r;
  reach_t [LANES-1:0] s1_col_r;
  reach_t [LANES-1:0] s1_row_r;

  always_ff @(posedge i_clk) begin
    if (i_valid) begin
      for (int lane = 0; lane < LANES; lane++) begin
        automatic logic [GROUP_W-1:0] a = {i_tag.gi[GROUP_W-2:0], 1'b0} - GROUP_W'(lane & 1);
        automatic logic [GROUP_W-1:0] b = {i_tag.gj[GROUP_W-2:0], 1'b0} - GROUP_W'(lane >> 1);
        automatic logic [2:0] qa = a[3] ? a[2:0] : ~a[2:0];
        automatic logic [2:0] qb = b[3] ? b[2:0] : ~b[2:0];
        s1_mag_r[lane]    <= i_mag[lane];
        s1_angle_r[lane]  <= i_angle[lane];
        s1_weight_r[lane] <= DESC_WEIGHT[{qb, qa}];
        s1_col_r[lane]    <= reach_of(a);
        s1_row_r[lane]    <= reach_of(b);
      end
      s1_lane_r <= i_tag.valid;
      s1_mark_r <= '{
          last_row: i_tag.gi == LAST_GROUP,
          last_job: i_tag.gi == LAST_GROUP && i_tag.gj == LAST_GROUP
      };
    end
  end

  // STAGES 2 TO 4: VOTE
  // The weight's two bytes are multiplied apart and their products are summed
  // in a stage of their own. A 21 x 8 slice product in one clock missed 575 MHz
  // by the layout estimate of synthesis.
  localparam int unsigned BYTE_W = 8;
  localparam int unsigned WEIGHT_BYTES = WEIGHT_W / BYTE_W;
  localparam int unsigned BYTE_PRODUCT_W = MAG_W + BYTE_W;

  logic vote_valid;
  logic [LANES-1:0][WEIGHT_BYTES-1:0][BYTE_PRODUCT_W-1:0] byte_product;
  logic [LANES-1:0][PRODUCT_W-1:0] vote_product_nxt;
  logic s2_valid_r;
  logic s3_valid_r;
  logic s4_valid_r;
  mark_t s2_mark_r, s3_mark_r, s4_mark_r;
  logic [LANES-1:0] s2_lane_r, s3_lane_r, s4_lane_r;
  angle_t [LANES-1:0] s2_angle_r, s3_angle_r, s4_angle_r;
  reach_t [LANES-1:0] s2_col_r, s3_col_r, s4_col_r;
  reach_t [LANES-1:0] s2_row_r, s3_row_r, s4_row_r;
  logic [LANES-1:0][PRODUCT_W-1:0] s4_product_r;

  for (genvar lane = 0; lane < LANES; lane++) begin : g_vote
    for (genvar part = 0; part < WEIGHT_BYTES; part++) begin : g_byte
      // The stage valids of this module follow the multiplier.
      /* verilator lint_off PINCONNECTEMPTY */
      skr_mult_pipe #(
          .A_W    (MAG_W),
          .B_W    (BYTE_W),
          .SLICE_W(BYTE_W / 2)
      ) u_vote (
          .i_clk  (i_clk),
          .i_rst_n(i_rst_n),
          .i_flush(i_flush),
          .i_valid(s1_valid_r),
          .i_a    (s1_mag_r[lane]),
          .i_b    (s1_weight_r[lane][part*BYTE_W+:BYTE_W]),
          .o_valid(),
          .o_p    (byte_product[lane][part])
      );
      /* verilator lint_on PINCONNECTEMPTY */
    end
  end

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      vote_product_nxt[lane] = '0;
      for (int part = 0; part < WEIGHT_BYTES; part++) begin
        vote_product_nxt[lane] = vote_product_nxt[lane]
            + (PRODUCT_W'(byte_product[lane][part]) << (part * BYTE_W));
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (s1_valid_r) begin
      s2_mark_r  <= s1_mark_r;
      s2_lane_r  <= s1_lane_r;
      s2_angle_r <= s1_angle_r;
      s2_col_r   <= s1_col_r;
      s2_row_r   <= s1_row_r;
    end
    if (s2_valid_r) begin
      s3_mark_r  <= s2_mark_r;
      s3_lane_r  <= s2_lane_r;
      s3_angle_r <= s2_angle_r;
      s3_col_r   <= s2_col_r;
      s3_row_r   <= s2_row_r;
    end
    if (s3_valid_r) begin
      s4_mark_r    <= s3_mark_r;
      s4_lane_r    <= s3_lane_r;
      s4_angle_r   <= s3_angle_r;
      s4_col_r     <= s3_col_r;
      s4_row_r     <= s3_row_r;
      s4_product_r <= vote_product_nxt;
    end
  end

  // STAGES 5 AND 6: ANGLE SPREAD
  // V f_a is formed once per cell. Each bin's share w V f_a is then exact, so
  // its shift equals that of the algorithm's (Q f_a) >> 13.
  logic [LANES-1:0][VOTE_W-1:0] vote;
  logic [LANES-1:0][SPREAD_W-1:0] spread;
  logic s5_valid_r;
  logic s6_valid_r;
  mark_t s5_mark_r, s6_mark_r;
  logic [LANES-1:0] s5_lane_r, s6_lane_r;
  logic [LANES-1:0][BIN_FIELD_W-1:0] s5_bin_r, s6_bin_r;
  logic [LANES-1:0][VOTE_W-1:0] s5_vote_r, s6_vote_r;
  reach_t [LANES-1:0] s5_col_r, s6_col_r;
  reach_t [LANES-1:0] s5_row_r, s6_row_r;

  for (genvar lane = 0; lane < LANES; lane++) begin : g_spread
    assign vote[lane] = s4_product_r[lane][VOTE_SHIFT+:VOTE_W];

    // The stage valids of this module follow the multiplier.
    /* verilator lint_off PINCONNECTEMPTY */
    skr_mult_pipe #(
        .A_W    (VOTE_W),
        .B_W    (FRAC_A_W),
        .SLICE_W(7)
    ) u_spread (
        .i_clk  (i_clk),
        .i_rst_n(i_rst_n),
        .i_flush(i_flush),
        .i_valid(vote_valid),
        .i_a    (vote[lane]),
        .i_b    (s4_angle_r[lane][FRAC_A_W-1:0]),
        .o_valid(),
        .o_p    (spread[lane])
    );
    /* verilator lint_on PINCONNECTEMPTY */
  end

  always_ff @(posedge i_clk) begin
    if (vote_valid) begin
      s5_mark_r <= s4_mark_r;
      s5_lane_r <= s4_lane_r;
      s5_vote_r <= vote;
      s5_col_r  <= s4_col_r;
      s5_row_r  <= s4_row_r;
      for (int lane = 0; lane < LANES; lane++) begin
        s5_bin_r[lane] <= s4_angle_r[lane][ANGLE_W-1-:BIN_FIELD_W];
      end
    end
    if (s5_valid_r) begin
      s6_mark_r <= s5_mark_r;
      s6_lane_r <= s5_lane_r;
      s6_vote_r <= s5_vote_r;
      s6_col_r  <= s5_col_r;
      s6_row_r  <= s5_row_r;
      s6_bin_r  <= s5_bin_r;
    end
  end

  // STAGE 7: ROW WEIGHTS
  logic s7_valid_r;
  mark_t s7_mark_r;
  logic [LANES-1:0] s7_lane_r;
  logic [LANES-1:0][BIN_FIELD_W-1:0] s7_bin_r;
  reach_t [LANES-1:0] s7_col_r;
  reach_t [LANES-1:0] s7_row_r;
  logic [LANES-1:0][1:0][ROW_PART_W-1:0] s7_part_r;
  logic [LANES-1:0][1:0][ROW_SPREAD_W-1:0] s7_spread_r;

  always_ff @(posedge i_clk) begin
    if (s6_valid_r) begin
      for (int lane = 0; lane < LANES; lane++) begin
        for (int offset = 0; offset < 2; offset++) begin
          automatic eighths_t weight = weight_of(s6_row_r[lane].frac, offset[0]);
          s7_part_r[lane][offset]   <= ROW_PART_W'(s6_vote_r[lane]) * ROW_PART_W'(weight);
          s7_spread_r[lane][offset] <= ROW_SPREAD_W'(spread[lane]) * ROW_SPREAD_W'(weight);
        end
      end
      s7_mark_r <= s6_mark_r;
      s7_lane_r <= s6_lane_r;
      s7_bin_r  <= s6_bin_r;
      s7_col_r  <= s6_col_r;
      s7_row_r  <= s6_row_r;
    end
  end

  // STAGE 8: COLUMN WEIGHTS
  // Target t is row offset t[1] and column offset t[0].
  localparam int unsigned TARGETS = 4;
  logic s8_valid_r;
  mark_t s8_mark_r;
  logic [LANES-1:0][BIN_FIELD_W-1:0] s8_bin_r;
  reach_t [LANES-1:0] s8_col_r;
  reach_t [LANES-1:0] s8_row_r;
  logic [LANES-1:0][TARGETS-1:0] s8_target_r;
  logic [LANES-1:0][TARGETS-1:0][PART_W-1:0] s8_part_r;
  logic [LANES-1:0][TARGETS-1:0][SPREAD_PART_W-1:0] s8_spread_r;

  always_ff @(posedge i_clk) begin
    if (s7_valid_r) begin
      for (int lane = 0; lane < LANES; lane++) begin
        for (int target = 0; target < TARGETS; target++) begin
          automatic logic row_offset = target[1];
          automatic logic col_offset = target[0];
          automatic eighths_t weight = weight_of(s7_col_r[lane].frac, col_offset);
          s8_part_r[lane][target] <= PART_W'(s7_part_r[lane][row_offset]) * PART_W'(weight);
          s8_spread_r[lane][target] <= SPREAD_PART_W'(s7_spread_r[lane][row_offset])
              * SPREAD_PART_W'(weight);
          s8_target_r[lane][target] <= s7_lane_r[lane] && reach_valid(
              s7_row_r[lane].first, row_offset
          ) && reach_valid(
              s7_col_r[lane].first, col_offset
          );
        end
      end
      s8_mark_r <= s7_mark_r;
      s8_bin_r  <= s7_bin_r;
      s8_col_r  <= s7_col_r;
      s8_row_r  <= s7_row_r;
    end
  end

  // STAGE 9: SPLIT BETWEEN ANGLE BINS AND SORT BY SUB-BANK
  // Sub-bank {r[0], c[0], bin[0]} receives at most one update per cell, at
  // entry {r[1], c[1], bin[2:1]}.
  logic s9_valid_r;
  mark_t s9_mark_r;
  update_t [LANES-1:0][SUB_BANKS-1:0] s9_update_r;

  always_ff @(posedge i_clk) begin
    if (s8_valid_r) begin
      for (int lane = 0; lane < LANES; lane++) begin
        for (int bank = 0; bank < SUB_BANKS; bank++) begin
          automatic logic row_parity = bank[2];
          automatic logic col_parity = bank[1];
          automatic logic bin_parity = bank[0];
          automatic logic row_offset = row_parity ^ s8_row_r[lane].first[0];
          automatic logic col_offset = col_parity ^ s8_col_r[lane].first[0];
          automatic logic [1:0] target = {row_offset, col_offset};
          automatic logic upper = s8_bin_r[lane][0] != bin_parity;
          automatic
          logic [PART_W-1:0]
          share = PART_W'(s8_spread_r[lane][target] >> ANGLE_FRAC_SHIFT);
          // Only the high bits of the row, column and bin select the entry.
          /* verilator lint_off UNUSEDSIGNAL */
          automatic logic [SPATIAL_W:0] row = s8_row_r[lane].first + {2'b00, row_offset};
          automatic logic [SPATIAL_W:0] col = s8_col_r[lane].first + {2'b00, col_offset};
          automatic logic [BIN_FIELD_W-1:0] bin = s8_bin_r[lane] + BIN_FIELD_W'(upper);
          /* verilator lint_on UNUSEDSIGNAL */
          s9_update_r[lane][bank].valid <= s8_target_r[lane][target];
          s9_update_r[lane][bank].entry <= {row[1], col[1], bin[2:1]};
          s9_update_r[lane][bank].value <= upper ? share : s8_part_r[lane][target] - share;
        end
      end
      s9_mark_r <= s8_mark_r;
    end
  end

  // STAGE 10: LANE HISTOGRAMS
  lane_acc_t [LANES-1:0][BINS-1:0] acc_r;
  lane_acc_t [LANES-1:0][SUB_BANKS-1:0] acc_sum;
  logic [LANES-1:0][BINS-1:0] acc_hit;

  function automatic logic [BIN_W-1:0] element_of(logic [2:0] parity, logic [ENTRY_W-1:0] entry);
    return {entry[3], parity[2], entry[2], parity[1], entry[1:0], parity[0]};
  endfunction

  always_comb begin
    acc_hit = '0;
    for (int lane = 0; lane < LANES; lane++) begin
      for (int bank = 0; bank < SUB_BANKS; bank++) begin
        automatic update_t update = s9_update_r[lane][bank];
        automatic logic [BIN_W-1:0] element = element_of(3'(bank), update.entry);
        acc_sum[lane][bank] = acc_r[lane][element] + LANE_ACC_W'(update.value);
        if (s9_valid_r && update.valid) acc_hit[lane][element] = 1'b1;
      end
    end
  end

  // DRAIN
  // Row r of a job is final once its group rows up to 3, 5, 7 or 8 are binned,
  // and the next job reaches it no earlier than its group row 0, 1, 3 or 5.
  logic [1:0] drain_job_r;
  logic [SPATIAL_W-1:0] drain_row_r;
  logic [SPATIAL_W:0] drain_step_r;  // group within the row
  logic bin_job_r;
  row_count_t bin_rows_r;
  row_count_t rows_ready;
  logic drain_binned;
  logic drain_fire;
  step_t drain_group;
  logic [BINS-1:0] drain_clear;

  always_comb begin
    case (drain_row_r)
      2'd0: rows_ready = row_count_t'(4);
      2'd1: rows_ready = row_count_t'(6);
      2'd2: rows_ready = row_count_t'(8);
      default: rows_ready = row_count_t'(GROUPS + 1);  // row 3 waits for the end of the job
    endcase
  end

  assign drain_binned = (bin_job_r != drain_job_r[0]) || (bin_rows_r >= rows_ready);
  assign drain_fire   = drain_binned && i_row_free[drain_row_r];
  assign drain_group  = {drain_row_r, drain_step_r};

  always_comb begin
    drain_clear = '0;
    for (int position = 0; position < PASS_WIDTH; position++) begin
      if (drain_fire) drain_clear[{drain_group, 2'(position)}] = 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    for (int lane = 0; lane < LANES; lane++) begin
      for (int element = 0; element < BINS; element++) begin
        if (!i_rst_n || i_flush) begin
          acc_r[lane][element] <= '0;
        end else begin
          automatic logic [2:0] bank = {element[5], element[3], element[0]};
          if (acc_hit[lane][element]) acc_r[lane][element] <= acc_sum[lane][bank];
          else if (drain_clear[element]) acc_r[lane][element] <= '0;
        end
      end
    end
  end

  // MERGE OF THE LANES
  logic d1_valid_r;
  logic d2_valid_r;
  step_t d1_group_r;
  step_t d2_group_r;
  lane_acc_t [PASS_WIDTH-1:0][LANES-1:0] d1_value_r;
  logic [PASS_WIDTH-1:0][1:0][PAIR_W-1:0] d2_pair_r;
  logic wr_valid_r;
  step_t wr_step_r;
  hist_group_t wr_data_r;

  always_ff @(posedge i_clk) begin
    if (drain_fire) begin
      for (int position = 0; position < PASS_WIDTH; position++) begin
        for (int lane = 0; lane < LANES; lane++) begin
          d1_value_r[position][lane] <= acc_r[lane][{drain_group, 2'(position)}];
        end
      end
      d1_group_r <= drain_group;
    end
    if (d1_valid_r) begin
      for (int position = 0; position < PASS_WIDTH; position++) begin
        d2_pair_r[position][0] <= PAIR_W'(d1_value_r[position][0]) + PAIR_W'(d1_value_r[position][1]);
        d2_pair_r[position][1] <= PAIR_W'(d1_value_r[position][2]) + PAIR_W'(d1_value_r[position][3]);
      end
      d2_group_r <= d1_group_r;
    end
    if (d2_valid_r) begin
      for (int position = 0; position < PASS_WIDTH; position++) begin
        wr_data_r[position] <= HIST_W'(d2_pair_r[position][0]) + HIST_W'(d2_pair_r[position][1]);
      end
      wr_step_r <= d2_group_r;
    end
  end

  // CONTROL
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      s1_valid_r   <= 1'b0;
      s2_valid_r   <= 1'b0;
      s3_valid_r   <= 1'b0;
      s4_valid_r   <= 1'b0;
      s5_valid_r   <= 1'b0;
      s6_valid_r   <= 1'b0;
      s7_valid_r   <= 1'b0;
      s8_valid_r   <= 1'b0;
      s9_valid_r   <= 1'b0;
      bin_job_r    <= 1'b0;
      bin_rows_r   <= '0;
      drain_job_r  <= '0;
      drain_row_r  <= '0;
      drain_step_r <= '0;
      d1_valid_r   <= 1'b0;
      d2_valid_r   <= 1'b0;
      wr_valid_r   <= 1'b0;
    end else begin
      s1_valid_r <= i_valid;
      s2_valid_r <= s1_valid_r;
      s3_valid_r <= s2_valid_r;
      s4_valid_r <= s3_valid_r;
      s5_valid_r <= vote_valid;
      s6_valid_r <= s5_valid_r;
      s7_valid_r <= s6_valid_r;
      s8_valid_r <= s7_valid_r;
      s9_valid_r <= s8_valid_r;
      if (s9_valid_r && s9_mark_r.last_row) begin
        if (s9_mark_r.last_job) begin
          bin_job_r  <= !bin_job_r;
          bin_rows_r <= '0;
        end else begin
          bin_rows_r <= bin_rows_r + 1'b1;
        end
      end
      if (drain_fire) begin
        {drain_row_r, drain_step_r} <= {drain_row_r, drain_step_r} + 1'b1;
        if (drain_row_r == SPATIAL_W'(LAST_ROW) && &drain_step_r) begin
          drain_job_r <= drain_job_r + 1'b1;
        end
      end
      d1_valid_r <= drain_fire;
      d2_valid_r <= d1_valid_r;
      wr_valid_r <= d2_valid_r;
    end
  end

  assign vote_valid = s4_valid_r;

  assign o_wr_valid = wr_valid_r;
  assign o_wr_step = wr_step_r;
  assign o_wr_data = wr_data_r;
  assign o_drain_job = drain_job_r;
  assign o_drain_rows = 3'(drain_row_r);
  assign o_idle = !(s1_valid_r || s2_valid_r || s3_valid_r || s4_valid_r || s5_valid_r
                    || s6_valid_r || s7_valid_r || s8_valid_r || s9_valid_r || d1_valid_r
                    || d2_valid_r || wr_valid_r) && bin_job_r == drain_job_r[0] && bin_rows_r == '0
                    && drain_row_r == '0;

  // ASSERTIONS
`ifndef SYNTHESIS
  a_no_clash :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
      drain_fire |-> ((acc_hit[0] | acc_hit[1] | acc_hit[2] | acc_hit[3]) & drain_clear) == '0)
  else $error("skr_desc_hist: a vote and the drain met in one bin");

  for (genvar lane = 0; lane < LANES; lane++) begin : g_check
    for (genvar bank = 0; bank < SUB_BANKS; bank++) begin : g_bank
      a_no_overflow :
      assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
          s9_valid_r && s9_update_r[lane][bank].valid |->
          {1'b0, acc_r[lane][element_of(
          bank, s9_update_r[lane][bank].entry
      )]} + (LANE_ACC_W + 1)'(s9_update_r[lane][bank].value) < (LANE_ACC_W + 1)'(1 << LANE_ACC_W))
      else $error("skr_desc_hist: lane histogram overflow");
    end
  end

  a_bin_rows :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
      bin_rows_r < row_count_t'(GROUPS))
  else $error("skr_desc_hist: group row count out of range");

  a_jobs_apart :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
      s9_valid_r && s9_mark_r.last_job |-> bin_job_r == drain_job_r[0])
  else $error("skr_desc_hist: binning ran two jobs ahead of the drain");
`endif

endmodule
