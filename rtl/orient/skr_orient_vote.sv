// Weighted votes of four CORDIC lanes into per-lane histograms, merged once per keypoint.
module skr_orient_vote
  import skr_arith_pkg::mag_t;
  import skr_arith_pkg::angle_t;
  import skr_orient_pkg::*;
  import skr_kp_tables_pkg::*;
(
    input  logic                      i_clk,
    input  logic                      i_rst_n,
    input  logic                      i_flush,
    input  logic                      i_valid,
    input  mag_t      [ORI_LANES-1:0] i_mag,
    input  angle_t    [ORI_LANES-1:0] i_angle,
    input  cell_tag_t                 i_tag,
    output logic                      o_hist_valid,
    output hist_t                     o_hist,
    input  logic                      i_hist_take
);

  localparam int unsigned MULT_SLICE_W = 8;
  localparam int unsigned MULT_LATENCY = 2;
  localparam int unsigned MERGE_W = BIN_W + 2;
  localparam bin_index_t LAST_BIN = bin_index_t'(BINS - 1);

  localparam int unsigned WEIGHTS = WEIGHT_QUARTER * WEIGHT_QUARTER;

  typedef logic [PROD_W-1:0] prod_t;
  typedef logic [MERGE_W-1:0] merge_t;

  // An index past the table never occurs. It reads as 0, so that no read leaves the table.
  function automatic weight_t cell_weight(weight_index_t index);
    return (int'(index) < WEIGHTS) ? ORI_WEIGHT[index] : '0;
  endfunction

  // STAGE VALIDS
  // Stage 0 registers the CORDIC result, stages 1 to 4 run the two products, stage 5
  // splits the vote and stage 6 is the histogram itself.
  localparam int unsigned SPLIT_STAGE = 2 * MULT_LATENCY + 1;
  logic [SPLIT_STAGE:0] valid_r;
  logic [SPLIT_STAGE:0] last_r;
  logic                 merge_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      valid_r <= '0;
      last_r  <= '0;
      merge_r <= 1'b0;
    end else begin
      valid_r <= {valid_r[SPLIT_STAGE-1:0], i_valid};
      last_r  <= {last_r[SPLIT_STAGE-1:0], i_valid && i_tag.last};
      merge_r <= valid_r[SPLIT_STAGE] && last_r[SPLIT_STAGE];
    end
  end

  // LANES
  bin_t [ORI_LANES-1:0][BINS-1:0] bins_r;

  for (genvar lane = 0; lane < ORI_LANES; lane++) begin : g_lane

    // Magnitude, weight and bin position
    mag_t    mag_r;
    weight_t weight_r;
    pos_t    pos_r;

    always_ff @(posedge i_clk) begin
      if (i_valid) begin
        mag_r    <= i_mag[lane];
        weight_r <= cell_weight(i_tag.weight[lane]);
        pos_r    <= (pos_t'(i_angle[lane]) << 5) + (pos_t'(i_angle[lane]) << 2);  // 36 theta
      end
    end

    // V = (M w) >> 16
    logic  weighted_valid;
    // The low product bits fall away in the shift.
    /* verilator lint_off UNUSEDSIGNAL */
    prod_t weighted;
    /* verilator lint_on UNUSEDSIGNAL */
    pos_t  pos_stage1_r;
    pos_t  pos_stage2_r;

    skr_mult_pipe #(
        .A_W    (VOTE_W),
        .B_W    (WEIGHT_W),
        .SLICE_W(MULT_SLICE_W)
    ) u_weight_mult (
        .i_clk  (i_clk),
        .i_rst_n(i_rst_n),
        .i_flush(i_flush),
        .i_valid(valid_r[0]),
        .i_a    (mag_r),
        .i_b    (weight_r),
        .o_valid(weighted_valid),
        .o_p    (weighted)
    );

    always_ff @(posedge i_clk) begin
      if (valid_r[0]) pos_stage1_r <= pos_r;
      if (valid_r[1]) pos_stage2_r <= pos_stage1_r;
    end

    // (V f) >> 16
    vote_t      vote;
    logic       upper_valid;
    /* verilator lint_off UNUSEDSIGNAL */
    prod_t      upper_prod;
    /* verilator lint_on UNUSEDSIGNAL */
    vote_t      vote_stage3_r;
    vote_t      vote_stage4_r;
    bin_index_t bin_stage3_r;
    bin_index_t bin_stage4_r;

    assign vote = weighted[PROD_W-1-:VOTE_W];

    skr_mult_pipe #(
        .A_W    (VOTE_W),
        .B_W    (FRAC_W),
        .SLICE_W(MULT_SLICE_W)
    ) u_frac_mult (
        .i_clk  (i_clk),
        .i_rst_n(i_rst_n),
        .i_flush(i_flush),
        .i_valid(valid_r[2]),
        .i_a    (vote),
        .i_b    (pos_stage2_r[FRAC_W-1:0]),
        .o_valid(upper_valid),
        .o_p    (upper_prod)
    );

    always_ff @(posedge i_clk) begin
      if (valid_r[2]) begin
        vote_stage3_r <= vote;
        bin_stage3_r  <= pos_stage2_r[POS_W-1:FRAC_W];
      end
      if (valid_r[3]) begin
        vote_stage4_r <= vote_stage3_r;
        bin_stage4_r  <= bin_stage3_r;
      end
    end

    // Split between bin b and bin b + 1
    vote_t                 upper;
    vote_t                 lower_r;
    vote_t                 upper_r;
    logic       [BINS-1:0] to_lower_r;
    logic       [BINS-1:0] to_upper_r;
    bin_index_t            next_bin;

    assign upper = upper_prod[PROD_W-1-:VOTE_W];
    assign next_bin = (bin_stage4_r == LAST_BIN) ? '0 : bin_stage4_r + 1'b1;

    always_ff @(posedge i_clk) begin
      if (!i_rst_n || i_flush) begin
        to_lower_r <= '0;
        to_upper_r <= '0;
      end else if (valid_r[4]) begin
        to_lower_r <= BINS'(1) << bin_stage4_r;
        to_upper_r <= BINS'(1) << next_bin;
      end else begin
        to_lower_r <= '0;
        to_upper_r <= '0;
      end
    end

    always_ff @(posedge i_clk) begin
      if (valid_r[4]) begin
        lower_r <= vote_stage4_r - upper;
        upper_r <= upper;
      end
    end

    // Histogram, cleared by the merge
    // A vote in the merge clock belongs to the next keypoint, so it starts the cleared bin.
    bin_t [BINS-1:0] share;

    always_comb begin
      for (int bin = 0; bin < BINS; bin++) begin
        share[bin] = to_lower_r[bin] ? bin_t'(lower_r) : (to_upper_r[bin] ? bin_t'(upper_r) : '0);
      end
    end

    always_ff @(posedge i_clk) begin
      if (!i_rst_n || i_flush) begin
        bins_r[lane] <= '0;
      end else begin
        for (int bin = 0; bin < BINS; bin++) begin
          bins_r[lane][bin] <= merge_r ? share[bin] : bins_r[lane][bin] + share[bin];
        end
      end
    end

  end

  // MERGE
  merge_t [BINS-1:0] merged;
  logic              hist_valid_r;
  hist_t             hist_r;

  always_comb begin
    for (int bin = 0; bin < BINS; bin++) begin
      merged[bin] = merge_t'(bins_r[0][bin]) + merge_t'(bins_r[1][bin]) +
          merge_t'(bins_r[2][bin]) + merge_t'(bins_r[3][bin]);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) hist_valid_r <= 1'b0;
    else if (merge_r) hist_valid_r <= 1'b1;
    else if (i_hist_take) hist_valid_r <= 1'b0;
  end

  always_ff @(posedge i_clk) begin
    if (merge_r) begin
      for (int bin = 0; bin < BINS; bin++) hist_r[bin] <= bin_t'(merged[bin]);
    end
  end

  assign o_hist_valid = hist_valid_r;
  assign o_hist = hist_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  a_merge_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
      merge_r |-> !hist_valid_r || i_hist_take)
  else $error("skr_orient_vote: merged histogram overwritten");

  for (genvar lane = 0; lane < ORI_LANES; lane++) begin : g_lane_check
    a_product_timing :
    assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
        g_lane[lane].weighted_valid == valid_r[2] && g_lane[lane].upper_valid == valid_r[4])
    else $error("skr_orient_vote: product out of step");

    a_weight_index :
    assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
        i_valid |-> int'(i_tag.weight[lane]) < WEIGHTS)
    else $error("skr_orient_vote: weight index %0d past the table", i_tag.weight[lane]);
  end

  a_take_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush) i_hist_take |-> hist_valid_r)
  else $error("skr_orient_vote: histogram taken while empty");

  for (genvar bin = 0; bin < BINS; bin++) begin : g_bin_check
    a_bin_width :
    assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
        merge_r |-> merged[bin][MERGE_W-1:BIN_W] == '0)
    else $error("skr_orient_vote: bin %0d beyond %0d bits", bin, BIN_W);
  end
`endif

endmodule
