// Histogram smoothing, peak search and the parabolic angle of every peak.
module skr_orient_peak
  import skr_orient_pkg::*;
  import skr_refine_pkg::recip_in_t;
  import skr_refine_pkg::recip_y_t;
  import skr_refine_pkg::recip_p_t;
  import skr_refine_pkg::RECIP_LATENCY;
  import skr_refine_pkg::RECIP_Y_W;
(
    input  logic       i_clk,
    input  logic       i_rst_n,
    input  logic       i_flush,
    input  logic       i_hist_valid,
    input  hist_t      i_hist,
    output logic       o_hist_take,
    output logic       o_release,     // the smoothed histogram is free again
    output logic       o_push,
    output job_entry_t o_entry,
    input  logic       i_pop          // an entry left the job queue
);

  localparam int unsigned FIVE_W = SMOOTH_W + 3;
  localparam int unsigned FIRST_GROUPS = 9;  // first maximum stage, four bins each
  localparam int unsigned SECOND_GROUPS = 3;  // second stage, three groups each
  localparam int unsigned CREDIT_W = $clog2(JOB_DEPTH + 1);
  localparam int unsigned COUNT_W = $clog2(MAX_PEAKS + 1);
  localparam int unsigned Y_SLICE_W = 7;
  localparam int unsigned Y_SLICES = 4;
  localparam int unsigned PART_W = ALIGNED_W + Y_SLICE_W + 1;
  localparam int unsigned DELTA_SUM_W = ALIGNED_W + RECIP_Y_W + 1;
  localparam int unsigned SCALE_SLICE_W = 8;
  localparam int unsigned SCALE_PART_W = PLACE_W + SCALE_SLICE_W + 1;
  localparam int unsigned ANGLE_SUM_W = PLACE_W + 17;
  localparam int unsigned WIDE_NUM_W = NUM_W + ANGLE_FRAC;

  typedef logic [FIVE_W-1:0] five_t;
  typedef logic signed [ALIGNED_W-1:0] aligned_t;
  typedef logic signed [DELTA_W-1:0] delta_t;
  typedef logic signed [PLACE_W-1:0] place_t;
  typedef logic signed [PART_W-1:0] part_t;
  typedef logic signed [SCALE_PART_W-1:0] scale_part_t;
  typedef logic signed [WIDE_NUM_W-1:0] wide_num_t;

  // Side data of one peak, delayed beside the reciprocal.
  typedef struct packed {
    logic drop;
    logic last;
    logic [PEAK_W-1:0] peak;
    bin_index_t bin;
  } peak_tag_t;

  typedef struct packed {
    peak_tag_t tag;
    num_t num;
  } peak_side_t;

  function automatic smooth_t larger(smooth_t a, smooth_t b);
    return (a >= b) ? a : b;
  endfunction

  function automatic smooth_t largest4(smooth_t a, smooth_t b, smooth_t c, smooth_t d);
    return larger(larger(a, b), larger(c, d));
  endfunction

  // SMOOTHING
  logic         smooth_valid_r;
  smooth_hist_t smooth_r;
  logic         take;
  logic         release_now;

  assign take = i_hist_valid && !smooth_valid_r;
  assign o_hist_take = take;

  always_ff @(posedge i_clk) begin
    if (take) begin
      for (int bin = 0; bin < BINS; bin++) begin
        smooth_r[bin] <= smooth_t'(i_hist[(bin+BINS-1)%BINS]) + (smooth_t'(i_hist[bin]) << 1) +
            smooth_t'(i_hist[(bin+1)%BINS]);
      end
    end
  end

  // ANALYSIS
  // Stage 1 finds the local peaks and the first maxima, stages 2 and 3 finish the
  // largest bin and stage 4 applies the 80 percent rule.
  logic    [              3:0] analysis_r;
  logic    [         BINS-1:0] local_r;
  five_t   [         BINS-1:0] five_r;
  smooth_t [ FIRST_GROUPS-1:0] max4_r;
  smooth_t [SECOND_GROUPS-1:0] max3_r;
  smooth_t                     top_r;
  logic    [         BINS-1:0] mask_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) analysis_r <= '0;
    else analysis_r <= {analysis_r[2:0], take};
  end

  always_ff @(posedge i_clk) begin
    if (analysis_r[0]) begin
      for (int bin = 0; bin < BINS; bin++) begin
        local_r[bin] <= (smooth_r[bin] > smooth_r[(bin+BINS-1)%BINS]) &&
            (smooth_r[bin] >= smooth_r[(bin+1)%BINS]);
        five_r[bin] <= (five_t'(smooth_r[bin]) << 2) + five_t'(smooth_r[bin]);
      end
      for (int group = 0; group < FIRST_GROUPS; group++) begin
        max4_r[group] <= largest4(smooth_r[4*group], smooth_r[4*group+1], smooth_r[4*group+2],
                                  smooth_r[4*group+3]);
      end
    end
    if (analysis_r[1]) begin
      for (int group = 0; group < SECOND_GROUPS; group++) begin
        max3_r[group] <= larger(larger(max4_r[3*group], max4_r[3*group+1]), max4_r[3*group+2]);
      end
    end
    if (analysis_r[2]) top_r <= larger(larger(max3_r[0], max3_r[1]), max3_r[2]);
  end

  // PEAK PICKING
  // Peaks leave lowest bin first, one a clock, while the job queue has room for them.
  logic                picking_r;
  logic [ COUNT_W-1:0] count_r;
  logic [CREDIT_W-1:0] reserved_r;
  logic                pick;
  logic [    BINS-1:0] lowest;
  logic [    BINS-1:0] remaining;

  assign pick = picking_r && (reserved_r < CREDIT_W'(JOB_DEPTH));
  assign lowest = mask_r & (~mask_r + 1'b1);
  assign remaining = mask_r & ~lowest;

  always_ff @(posedge i_clk) begin
    if (analysis_r[3]) begin
      for (int bin = 0; bin < BINS; bin++) begin
        mask_r[bin] <= local_r[bin] && (five_r[bin] >= (five_t'(top_r) << 2));
      end
    end else if (pick) begin
      mask_r <= remaining;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      picking_r  <= 1'b0;
      count_r    <= '0;
      reserved_r <= '0;
    end else begin
      if (analysis_r[3]) begin
        picking_r <= 1'b1;
        count_r   <= '0;
      end else if (pick) begin
        if (remaining == '0) picking_r <= 1'b0;
        count_r <= count_r + 1'b1;
      end
      reserved_r <= reserved_r + CREDIT_W'(pick) - CREDIT_W'(i_pop);
    end
  end

  // Stage 1: the chosen bin
  logic              pick_valid_r;
  logic              pick_drop_r;
  logic              pick_last_r;
  logic [  BINS-1:0] pick_onehot_r;
  logic [PEAK_W-1:0] pick_peak_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) pick_valid_r <= 1'b0;
    else pick_valid_r <= pick;
  end

  always_ff @(posedge i_clk) begin
    if (pick) begin
      pick_drop_r   <= (mask_r == '0);
      pick_last_r   <= (remaining == '0);
      pick_onehot_r <= lowest;
      pick_peak_r   <= PEAK_W'(count_r);
    end
  end

  // Stage 2: the three bins around it
  logic       sel_valid_r;
  peak_tag_t  sel_side_r;
  smooth_t    sel_left_r;
  smooth_t    sel_centre_r;
  smooth_t    sel_right_r;
  smooth_t    left;
  smooth_t    centre;
  smooth_t    right;
  bin_index_t bin;

  always_comb begin
    left   = '0;
    centre = '0;
    right  = '0;
    bin    = '0;
    for (int index = 0; index < BINS; index++) begin
      if (pick_onehot_r[index]) begin
        left   = left | smooth_r[(index+BINS-1)%BINS];
        centre = centre | smooth_r[index];
        right  = right | smooth_r[(index+1)%BINS];
        bin    = bin | BIN_INDEX_W'(index);
      end
    end
  end

  assign release_now = pick_valid_r && (pick_last_r || pick_drop_r);
  assign o_release   = release_now;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) smooth_valid_r <= 1'b0;
    else if (take) smooth_valid_r <= 1'b1;
    else if (release_now) smooth_valid_r <= 1'b0;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) sel_valid_r <= 1'b0;
    else sel_valid_r <= pick_valid_r;
  end

  always_ff @(posedge i_clk) begin
    if (pick_valid_r) begin
      sel_side_r.drop <= pick_drop_r;
      sel_side_r.last <= pick_last_r;
      sel_side_r.peak <= pick_peak_r;
      sel_side_r.bin  <= bin;
      sel_left_r      <= left;
      sel_centre_r    <= centre;
      sel_right_r     <= right;
    end
  end

  // Stage 3: numerator and denominator of the parabola
  logic       fit_valid_r;
  peak_side_t fit_side_r;
  den_t       fit_den_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) fit_valid_r <= 1'b0;
    else fit_valid_r <= sel_valid_r;
  end

  always_ff @(posedge i_clk) begin
    if (sel_valid_r) begin
      fit_side_r.tag <= sel_side_r;
      fit_side_r.num <= num_t'(sel_right_r) - num_t'(sel_left_r);
      fit_den_r      <= (den_t'(sel_centre_r) << 1) - den_t'(sel_left_r) - den_t'(sel_right_r);
    end
  end

  // RECIPROCAL
  logic       recip_valid;
  recip_y_t   recip_y;
  recip_p_t   recip_p;
  logic       side_valid_r[RECIP_LATENCY];
  peak_side_t side_r      [RECIP_LATENCY];

  skr_recip u_recip (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_flush(i_flush),
      .i_valid(fit_valid_r && !fit_side_r.tag.drop),
      .i_a    (recip_in_t'(fit_den_r)),
      .o_valid(recip_valid),
      .o_y    (recip_y),
      .o_p    (recip_p)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      for (int stage = 0; stage < RECIP_LATENCY; stage++) side_valid_r[stage] <= 1'b0;
    end else begin
      side_valid_r[0] <= fit_valid_r;
      for (int stage = 1; stage < RECIP_LATENCY; stage++) begin
        side_valid_r[stage] <= side_valid_r[stage-1];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    side_r[0] <= fit_side_r;
    for (int stage = 1; stage < RECIP_LATENCY; stage++) side_r[stage] <= side_r[stage-1];
  end

  logic       side_valid;
  peak_side_t side;

  assign side_valid = side_valid_r[RECIP_LATENCY-1];
  assign side = side_r[RECIP_LATENCY-1];

  // ANGLE
  // Stage 1: a = num 2^(20 - p), floored
  logic       align_valid_r;
  peak_side_t align_side_r;
  aligned_t   aligned_r;
  recip_y_t   align_y_r;
  wide_num_t  wide_num;

  assign wide_num = wide_num_t'(side.num) <<< ANGLE_FRAC;

  always_ff @(posedge i_clk) begin
    if (side_valid) begin
      align_side_r <= side;
      aligned_r    <= aligned_t'(wide_num >>> recip_p);
      align_y_r    <= recip_y;
    end
  end

  // Stages 2 and 3: delta = (a y) >> 25
  logic                                 part_valid_r;
  peak_side_t                           part_side_r;
  part_t       [          Y_SLICES-1:0] part_r;
  logic                                 delta_valid_r;
  peak_side_t                           delta_side_r;
  delta_t                               delta_r;
  logic        [Y_SLICES*Y_SLICE_W-1:0] y_wide;
  logic signed [       DELTA_SUM_W-1:0] delta_sum;

  assign y_wide = (Y_SLICES * Y_SLICE_W)'(align_y_r);

  always_ff @(posedge i_clk) begin
    if (align_valid_r) begin
      part_side_r <= align_side_r;
      for (int slice = 0; slice < Y_SLICES; slice++) begin
        part_r[slice] <= part_t'(aligned_r) *
            part_t'($signed({1'b0, y_wide[slice*Y_SLICE_W+:Y_SLICE_W]}));
      end
    end
  end

  always_comb begin
    delta_sum = '0;
    for (int slice = 0; slice < Y_SLICES; slice++) begin
      delta_sum = delta_sum + (DELTA_SUM_W'(part_r[slice]) <<< (slice * Y_SLICE_W));
    end
  end

  always_ff @(posedge i_clk) begin
    if (part_valid_r) begin
      delta_side_r <= part_side_r;
      delta_r      <= delta_t'(delta_sum >>> DELTA_SHIFT);
    end
  end

  // Stage 4: P = (k << 20) + delta
  logic       place_valid_r;
  peak_side_t place_side_r;
  place_t     place_r;

  always_ff @(posedge i_clk) begin
    if (delta_valid_r) begin
      place_side_r <= delta_side_r;
      place_r      <= (place_t'(delta_side_r.tag.bin) <<< ANGLE_FRAC) + place_t'(delta_r);
    end
  end

  // Stages 5 and 6: ((P 58254 + 2^24) >> 25) & 0xFFFF
  localparam logic [15:0] SCALE = 16'(ANGLE_SCALE);
  localparam logic signed [ANGLE_SUM_W-1:0] ANGLE_ROUND = ANGLE_SUM_W'(1) <<< (ANGLE_SHIFT - 1);

  logic                          scale_valid_r;
  // The bin and numerator are spent, and only bits 25 to 40 of the sum form the angle.
  /* verilator lint_off UNUSEDSIGNAL */
  peak_side_t                    scale_side_r;
  scale_part_t                   scale_low_r;
  scale_part_t                   scale_high_r;
  logic signed [ANGLE_SUM_W-1:0] angle_sum;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                          push_r;
  job_entry_t                    entry_r;

  always_ff @(posedge i_clk) begin
    if (place_valid_r) begin
      scale_side_r <= place_side_r;
      scale_low_r <= scale_part_t'(place_r) * scale_part_t'($signed(
          {1'b0, SCALE[SCALE_SLICE_W-1:0]}
      ));
      scale_high_r <= scale_part_t'(place_r) * scale_part_t'($signed(
          {1'b0, SCALE[15:SCALE_SLICE_W]}
      ));
    end
  end

  assign angle_sum = ANGLE_SUM_W'(scale_low_r) + (ANGLE_SUM_W'(scale_high_r) <<< SCALE_SLICE_W) +
      ANGLE_ROUND;

  always_ff @(posedge i_clk) begin
    if (scale_valid_r) begin
      entry_r.drop  <= scale_side_r.tag.drop;
      entry_r.last  <= scale_side_r.tag.last;
      entry_r.peak  <= scale_side_r.tag.peak;
      entry_r.angle <= angle_sum[ANGLE_SHIFT+:16];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      align_valid_r <= 1'b0;
      part_valid_r  <= 1'b0;
      delta_valid_r <= 1'b0;
      place_valid_r <= 1'b0;
      scale_valid_r <= 1'b0;
      push_r        <= 1'b0;
    end else begin
      align_valid_r <= side_valid;
      part_valid_r  <= align_valid_r;
      delta_valid_r <= part_valid_r;
      place_valid_r <= delta_valid_r;
      scale_valid_r <= place_valid_r;
      push_r        <= scale_valid_r;
    end
  end

  assign o_push  = push_r;
  assign o_entry = entry_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  a_recip_in_step :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
      recip_valid |-> side_valid && !side.tag.drop)
  else $error("skr_orient_peak: reciprocal out of step with its side data");

  a_recip_present :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
      side_valid && !side.tag.drop |-> recip_valid)
  else $error("skr_orient_peak: reciprocal result missing");

  a_parabola :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
      fit_valid_r && !fit_side_r.tag.drop |-> fit_den_r > 0 &&
      (fit_side_r.num < 0 ? -fit_side_r.num : fit_side_r.num) <= NUM_W'(fit_den_r))
  else $error("skr_orient_peak: parabola outside its range");

  a_credit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
      reserved_r <= CREDIT_W'(JOB_DEPTH))
  else $error("skr_orient_peak: more entries than the job queue holds");

  a_pop_reserved :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush) i_pop |-> reserved_r != '0)
  else $error("skr_orient_peak: pop without an entry");

  a_peak_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
      count_r <= COUNT_W'(MAX_PEAKS))
  else $error("skr_orient_peak: more than %0d peaks", MAX_PEAKS);

  a_pick_in_analysis :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush) picking_r |-> smooth_valid_r)
  else $error("skr_orient_peak: picking without a histogram");
`endif

endmodule
