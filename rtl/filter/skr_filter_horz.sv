// Horizontal pass of all six scales over a sliding window of vertical results.
module skr_filter_horz
  import skr_pkg::*;
  import skr_filter_pkg::*;
(
    input  logic         i_clk,
    input  logic         i_rst_n,
    input  logic         i_flush,
    input  logic         i_freeze,
    input  kernel_bank_t i_kernels,
    input  logic         i_valid,
    input  filter_tag_t  i_tag,
    input  scale_pair_t  i_v,
    output logic         o_g_valid,
    output gauss_pair_t  o_g,
    output logic         o_idle
);

  localparam int unsigned CENTRE_COL = NUM_LANES * LAG_PAIRS;  // lane 0 of the output pair

  // WINDOW
  scale_pair_t [ WIN_PAIRS-1:0]                window_r;  // [0] oldest
  pix_t        [NUM_SCALES-1:0][ WIN_COLS-1:0] cols;  // [j] is output column - 16 + j
  logic                                        emits;
  gauss_tag_t                                  out_tag;

  // PRE-ADD STAGE
  tap_set_t    [NUM_SCALES-1:0][NUM_LANES-1:0] pre_taps_nxt;
  tap_set_t    [NUM_SCALES-1:0][NUM_LANES-1:0] pre_taps_r;
  logic                                        pre_valid_r;
  gauss_tag_t                                  pre_tag_r;

  // DOT STAGES
  logic        [NUM_SCALES-1:0][NUM_LANES-1:0] dot_valid;
  scale_pair_t                                 sums;
  logic        [DOT_STAGES-1:0]                tag_valid_r;
  gauss_tag_t  [DOT_STAGES-1:0]                tag_r;

  // SLIDING WINDOW
  always_ff @(posedge i_clk) begin
    if (!i_freeze && i_valid) window_r <= {i_v, window_r[WIN_PAIRS-1:1]};
  end

  for (genvar scale = 0; scale < NUM_SCALES; scale++) begin : g_cols
    for (genvar col = 0; col < WIN_COLS; col++) begin : g_col
      if (col < NUM_LANES * WIN_PAIRS) begin : g_stored
        assign cols[scale][col] = window_r[col/NUM_LANES][scale][col%NUM_LANES];
      end else begin : g_newest
        assign cols[scale][col] = i_v[scale][col%NUM_LANES];
      end
    end
  end

  // OUTPUT POSITION
  // The newest pair completes the output pair 16 columns to its left, from pair 16
  // of a row on.
  assign emits = i_valid && (i_tag.pair >= pair_idx_t'(FIRST_OUT_PAIR));

  always_comb begin
    out_tag.sol = (i_tag.pair == pair_idx_t'(FIRST_OUT_PAIR));
    out_tag.eol = i_tag.eol;
    out_tag.eos = i_tag.eos;
    out_tag.x0  = i_tag.x0;
    out_tag.xe  = i_tag.xe;
    out_tag.row = i_tag.row - row_t'(FILTER_REACH);
    out_tag.col = i_tag.col - col_t'(CENTRE_COL);
    out_tag.sos = out_tag.sol && (out_tag.row == '0);
  end

  // SYMMETRIC PRE-ADD
  for (genvar scale = 0; scale < NUM_SCALES; scale++) begin : g_scale_pre
    for (genvar lane = 0; lane < NUM_LANES; lane++) begin : g_lane
      assign pre_taps_nxt[scale][lane][0] = TAP_W'(cols[scale][CENTRE_COL+lane]);
      for (genvar tap = 1; tap < TAPS_HALF; tap++) begin : g_tap
        assign pre_taps_nxt[scale][lane][tap] = TAP_W'(cols[scale][CENTRE_COL+lane-tap]) +
            TAP_W'(cols[scale][CENTRE_COL+lane+tap]);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) pre_valid_r <= 1'b0;
    else if (!i_freeze) pre_valid_r <= emits;
  end

  always_ff @(posedge i_clk) begin
    if (!i_freeze && i_valid) begin
      pre_taps_r <= pre_taps_nxt;
      pre_tag_r  <= out_tag;
    end
  end

  // MULTIPLY AND SUM
  for (genvar scale = 0; scale < NUM_SCALES; scale++) begin : g_scale
    for (genvar lane = 0; lane < NUM_LANES; lane++) begin : g_lane
      skr_filter_dot u_dot (
          .i_clk   (i_clk),
          .i_rst_n (i_rst_n),
          .i_flush(i_flush),
          .i_freeze(i_freeze),
          .i_valid (pre_valid_r),
          .i_taps  (pre_taps_r[scale][lane]),
          .i_kernel(i_kernels[scale]),
          .o_valid (dot_valid[scale][lane]),
          .o_sum   (sums[scale][lane])
      );
    end
  end

  // POSITION ALONGSIDE THE DOT STAGES
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) tag_valid_r <= '0;
    else if (!i_freeze) tag_valid_r <= {tag_valid_r[DOT_STAGES-2:0], pre_valid_r};
  end

  always_ff @(posedge i_clk) begin
    if (!i_freeze) begin
      if (pre_valid_r) tag_r[0] <= pre_tag_r;
      for (int stage = 1; stage < DOT_STAGES; stage++) begin
        if (tag_valid_r[stage-1]) tag_r[stage] <= tag_r[stage-1];
      end
    end
  end

  // OUTPUT
  always_comb begin
    o_g.sos = tag_r[DOT_STAGES-1].sos;
    o_g.eos = tag_r[DOT_STAGES-1].eos;
    o_g.sol = tag_r[DOT_STAGES-1].sol;
    o_g.eol = tag_r[DOT_STAGES-1].eol;
    o_g.x0  = tag_r[DOT_STAGES-1].x0;
    o_g.xe  = tag_r[DOT_STAGES-1].xe;
    o_g.row = tag_r[DOT_STAGES-1].row;
    o_g.col = tag_r[DOT_STAGES-1].col;
    o_g.g   = sums;
  end

  assign o_g_valid = tag_valid_r[DOT_STAGES-1];
  assign o_idle    = !(pre_valid_r || (|tag_valid_r));

  // ASSERTIONS
`ifndef SYNTHESIS
  col_t next_col_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) next_col_r <= '0;
    else if (!i_freeze && o_g_valid) next_col_r <= o_g.col + col_t'(NUM_LANES);
  end

  a_stripe_starts_in_preroll :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush) i_valid && i_tag.sos |->
      i_tag.sol && (i_tag.row == -row_t'(FILTER_REACH)))
  else $error("skr_filter_horz: stripe does not begin at the first preroll row");

  a_marker_matches_pair :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush) i_valid |->
      i_tag.sol == (i_tag.pair == '0))
  else $error("skr_filter_horz: row marker and pair index disagree");

  a_hold_on_freeze :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
      i_freeze && i_rst_n && !i_flush |=> $stable(
      o_g_valid
  ) && $stable(
      o_g
  ))
  else $error("skr_filter_horz: output moved while frozen");

  a_even_column :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush) o_g_valid |-> !o_g.col[0])
  else $error("skr_filter_horz: lane 0 at an odd column");

  a_row_starts_at_margin :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush) o_g_valid && o_g.sol |->
      o_g.col == col_t'(o_g.x0) - col_t'(GAUSS_MARGIN))
  else $error("skr_filter_horz: row does not begin 40 columns left of the interior");

  a_columns_in_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush) o_g_valid && !o_g.sol |->
      o_g.col == next_col_r)
  else $error("skr_filter_horz: output columns out of order");

  a_row_ends_at_margin :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush) o_g_valid && o_g.eol |->
      o_g.col == col_t'(o_g.xe) + col_t'(GAUSS_MARGIN - NUM_LANES))
  else $error("skr_filter_horz: row does not end 40 columns right of the interior");

  a_dots_in_step :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush) dot_valid == {
      (NUM_SCALES * NUM_LANES) {o_g_valid}
  })
  else $error("skr_filter_horz: dot products out of step with the position pipeline");
`endif

endmodule
