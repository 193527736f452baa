// Quadratic fit of one stencil: operands, adjugate solve, singularity and edge tests.
module skr_refine_fit
  import skr_pkg::*;
  import skr_refine_pkg::*;
(
    input  logic                  i_clk,
    input  logic                  i_rst_n,
    input  logic                  i_flush,
    input  logic     [EDGE_W-1:0] i_edge_ratio,
    input  logic                  i_valid,
    input  stencil_t              i_stencil,
    output logic                  o_valid,
    output logic                  o_singular,
    output logic                  o_edge,        // fails the edge test
    output offset_t  [  AXES-1:0] o_offset,
    output grad_t    [  AXES-1:0] o_grad         // exact R
);

  localparam int unsigned LATENCY = FIT_LATENCY;
  localparam int unsigned SOLVE_STAGE = 10;  // |det| enters the reciprocal
  localparam int unsigned NUM_ADJ = 6;
  localparam int unsigned PROD_W = 2 * NORM_W;
  localparam int unsigned NEG_W = NORM_W + 1;  // -R'
  localparam int unsigned ADJ_HI_W = ADJ_W - ADJ_LO_W;
  localparam int unsigned DET_PART_W = NORM_W + ADJ_HI_W;
  localparam int unsigned NUM_PART_W = NEG_W + ADJ_HI_W;
  localparam int unsigned PIECE_W = 8;  // low piece of an adjugate part in a numerator product
  localparam int unsigned PIECE_PROD_W = NEG_W + PIECE_W + 1;
  localparam int unsigned SQUARE_W = 2 * NORM_W - 1;  // k^2, k at most 2^15
  localparam int unsigned CUBE_PART_W = SQUARE_W + 1;
  localparam int unsigned TRACE_W = NORM_W + 1;
  localparam int unsigned TRACE_SQ_W = 2 * TRACE_W;
  localparam int unsigned RHS_PART_W = ADJ_HI_W + EDGE_SQ_W + 1;
  localparam int unsigned Y_HALF_W = 12;
  localparam int unsigned PRODUCT_W = SCALED_W + 2 * Y_HALF_W;
  localparam int unsigned QUOTIENT_W = OFFSET_W + 2;
  localparam int unsigned NORM_LIMIT_BIT = NORM_W - 1;  // bitlen above 15 sets e
  localparam int unsigned SAT_EXTRA = 2;  // |n| >= 2^(p + 2)

  // Adjugate entry a is P[a][0] - P[a][1], entries ordered xx, yy, ss, xy, xs, ys.
  localparam int unsigned ADJ_XX = 0;
  localparam int unsigned ADJ_YY = 1;
  localparam int unsigned ADJ_SS = 2;
  localparam int unsigned ADJ_XY = 3;
  localparam int unsigned ADJ_XS = 4;
  localparam int unsigned ADJ_YS = 5;

  logic  [LATENCY:1] valid_r;

  // OPERANDS
  grad_t [ AXES-1:0] diff_grad_r;
  hess_t [ AXES-1:0] diff_diag_r;
  grad_t [PAIRS-1:0] diff_off_r;

  always_ff @(posedge i_clk) begin
    for (int axis = 0; axis < AXES; axis++) begin
      diff_grad_r[axis] <= GRAD_W'(2) * (GRAD_W'(i_stencil.plus[axis]) - GRAD_W'(i_stencil.minus[axis]));
      diff_diag_r[axis] <= HESS_W'(4) * (HESS_W'(i_stencil.plus[axis]) +
          HESS_W'(i_stencil.minus[axis]) - HESS_W'(2) * HESS_W'(i_stencil.centre));
    end
    for (int pair = 0; pair < PAIRS; pair++) begin
      diff_off_r[pair] <= GRAD_W'(i_stencil.corner[pair][0]) - GRAD_W'(i_stencil.corner[pair][1]) -
          GRAD_W'(i_stencil.corner[pair][2]) + GRAD_W'(i_stencil.corner[pair][3]);
    end
  end

  // BLOCK EXPONENT
  // bitlen of the largest magnitude equals bitlen of the OR of all magnitudes.
  mag_t mag_or;
  mag_t mag_or_r;
  grad_t [AXES-1:0] mag_grad_r;
  hess_t [AXES-1:0] mag_diag_r;
  grad_t [PAIRS-1:0] mag_off_r;

  always_comb begin
    mag_or = '0;
    for (int index = 0; index < AXES; index++) begin
      mag_or = mag_or | magnitude(HESS_W'(diff_grad_r[index])) | magnitude(diff_diag_r[index]) |
          magnitude(HESS_W'(diff_off_r[index]));
    end
  end

  always_ff @(posedge i_clk) begin
    mag_or_r   <= mag_or;
    mag_grad_r <= diff_grad_r;
    mag_diag_r <= diff_diag_r;
    mag_off_r  <= diff_off_r;
  end

  // NORMALIZATION
  shift_t block_shift;
  norm_t [AXES-1:0] norm_grad_r;
  norm_t [AXES-1:0] norm_diag_r;
  norm_t [PAIRS-1:0] norm_off_r;
  grad_t [AXES-1:0] norm_exact_r;

  always_comb begin
    block_shift = '0;
    for (int bit_index = NORM_LIMIT_BIT; bit_index < MAG_W; bit_index++) begin
      if (mag_or_r[bit_index]) block_shift = SHIFT_W'(bit_index - NORM_LIMIT_BIT + 1);
    end
  end

  always_ff @(posedge i_clk) begin
    for (int index = 0; index < AXES; index++) begin
      norm_grad_r[index] <= NORM_W'(mag_grad_r[index] >>> block_shift);
      norm_diag_r[index] <= NORM_W'(mag_diag_r[index] >>> block_shift);
      norm_off_r[index]  <= NORM_W'(mag_off_r[index] >>> block_shift);
    end
    norm_exact_r <= mag_grad_r;
  end

  // ADJUGATE PRODUCTS
  norm_t k_xx;
  norm_t k_yy;
  norm_t k_ss;
  norm_t k_xy;
  norm_t k_xs;
  norm_t k_ys;
  logic signed [PROD_W-1:0] adj_prod_r[NUM_ADJ][2];
  norm_mag_t [NUM_ADJ-1:0] abs_k_r;
  logic signed [TRACE_W-1:0] trace_r;
  norm_t [AXES-1:0] det_row_r;  // K'_xx, K'_xy, K'_xs
  logic signed [NEG_W-1:0] neg_grad_r[AXES];
  grad_t [AXES-1:0] adj_exact_r;

  assign k_xx = norm_diag_r[AXIS_X];
  assign k_yy = norm_diag_r[AXIS_Y];
  assign k_ss = norm_diag_r[AXIS_S];
  assign k_xy = norm_off_r[PAIR_XY];
  assign k_xs = norm_off_r[PAIR_XS];
  assign k_ys = norm_off_r[PAIR_YS];

  always_ff @(posedge i_clk) begin
    adj_prod_r[ADJ_XX][0] <= PROD_W'(k_yy) * PROD_W'(k_ss);
    adj_prod_r[ADJ_XX][1] <= PROD_W'(k_ys) * PROD_W'(k_ys);
    adj_prod_r[ADJ_YY][0] <= PROD_W'(k_xx) * PROD_W'(k_ss);
    adj_prod_r[ADJ_YY][1] <= PROD_W'(k_xs) * PROD_W'(k_xs);
    adj_prod_r[ADJ_SS][0] <= PROD_W'(k_xx) * PROD_W'(k_yy);
    adj_prod_r[ADJ_SS][1] <= PROD_W'(k_xy) * PROD_W'(k_xy);
    adj_prod_r[ADJ_XY][0] <= PROD_W'(k_xs) * PROD_W'(k_ys);
    adj_prod_r[ADJ_XY][1] <= PROD_W'(k_xy) * PROD_W'(k_ss);
    adj_prod_r[ADJ_XS][0] <= PROD_W'(k_xy) * PROD_W'(k_ys);
    adj_prod_r[ADJ_XS][1] <= PROD_W'(k_xs) * PROD_W'(k_yy);
    adj_prod_r[ADJ_YS][0] <= PROD_W'(k_xy) * PROD_W'(k_xs);
    adj_prod_r[ADJ_YS][1] <= PROD_W'(k_xx) * PROD_W'(k_ys);
    for (int index = 0; index < AXES; index++) begin
      abs_k_r[index]      <= norm_magnitude(norm_diag_r[index]);
      abs_k_r[AXES+index] <= norm_magnitude(norm_off_r[index]);
      neg_grad_r[index]   <= -NEG_W'(norm_grad_r[index]);
    end
    trace_r     <= TRACE_W'(k_xx) + TRACE_W'(k_yy);
    det_row_r   <= {k_xs, k_xy, k_xx};
    adj_exact_r <= norm_exact_r;
  end

  // ADJUGATE
  // The largest |K'| is reduced over two clocks, three pairs first.
  adj_t adj_r[NUM_ADJ];
  norm_mag_t pair_max_r[3];
  logic [TRACE_SQ_W-1:0] trace_sq_r;
  norm_t [AXES-1:0] adj_row_r;
  logic signed [NEG_W-1:0] adj_neg_r[AXES];
  grad_t [AXES-1:0] sum_exact_r;

  always_ff @(posedge i_clk) begin
    for (int entry = 0; entry < NUM_ADJ; entry++) begin
      adj_r[entry] <= ADJ_W'(adj_prod_r[entry][0]) - ADJ_W'(adj_prod_r[entry][1]);
    end
    for (int pair = 0; pair < 3; pair++) begin
      pair_max_r[pair] <= (abs_k_r[2*pair] > abs_k_r[2*pair+1]) ? abs_k_r[2*pair] : abs_k_r[2*pair+1];
    end
    trace_sq_r  <= TRACE_SQ_W'(TRACE_SQ_W'(trace_r) * TRACE_SQ_W'(trace_r));
    adj_row_r   <= det_row_r;
    adj_neg_r   <= neg_grad_r;
    sum_exact_r <= adj_exact_r;
  end

  // SPLIT PRODUCTS
  // Adjugate entries are split at bit 16 so that every multiply stays near 16 x 17 bits.
  // The numerator products split each part again at bit 8, because -R' is 17 bits wide
  // and a 17 x 17 multiply misses the clock. Their pieces are joined a clock later.
  adj_t adj_m[AXES][AXES];
  logic signed [DET_PART_W-1:0] det_part_r[AXES][2];
  logic signed [PIECE_PROD_W-1:0] num_piece_r[AXES][AXES][2][2];  // [part][high, low piece]
  norm_mag_t k_max_r;
  logic [EDGE_LHS_W-1:0] edge_lhs_r;
  logic signed [RHS_PART_W-1:0] edge_rhs_part_r[2];
  grad_t [AXES-1:0] part_exact_r;

  logic [EDGE_W-1:0] edge_ratio_r;
  logic [EDGE_W:0] edge_base;  // E + 16
  logic [EDGE_SQ_W-1:0] edge_sq_r;
  logic [EDGE_W+4-1:0] edge_lhs_coef_r;  // 16 E

  always_comb begin
    adj_m[0][0] = adj_r[ADJ_XX];
    adj_m[0][1] = adj_r[ADJ_XY];
    adj_m[0][2] = adj_r[ADJ_XS];
    adj_m[1][0] = adj_r[ADJ_XY];
    adj_m[1][1] = adj_r[ADJ_YY];
    adj_m[1][2] = adj_r[ADJ_YS];
    adj_m[2][0] = adj_r[ADJ_XS];
    adj_m[2][1] = adj_r[ADJ_YS];
    adj_m[2][2] = adj_r[ADJ_SS];
  end

  assign edge_base = (EDGE_W + 1)'(edge_ratio_r) + (EDGE_W + 1)'(16);

  always_ff @(posedge i_clk) begin
    edge_ratio_r    <= i_edge_ratio;
    edge_sq_r       <= EDGE_SQ_W'(edge_base) * EDGE_SQ_W'(edge_base);
    edge_lhs_coef_r <= {edge_ratio_r, 4'b0000};
  end

  always_ff @(posedge i_clk) begin
    for (int col = 0; col < AXES; col++) begin
      det_part_r[col][0] <= DET_PART_W'(adj_row_r[col]) * DET_PART_W'(adj_m[0][col] >>> ADJ_LO_W);
      det_part_r[col][1] <= DET_PART_W'(adj_row_r[col]) * DET_PART_W'($signed(
          {1'b0, adj_m[0][col][ADJ_LO_W-1:0]}
      ));
      for (int row = 0; row < AXES; row++) begin
        num_piece_r[row][col][0][0] <= PIECE_PROD_W'(adj_neg_r[col]) * PIECE_PROD_W'(
            adj_m[row][col] >>> (ADJ_LO_W + PIECE_W));
        num_piece_r[row][col][0][1] <= PIECE_PROD_W'(adj_neg_r[col]) * PIECE_PROD_W'($signed(
            {1'b0, adj_m[row][col][ADJ_LO_W+PIECE_W-1:ADJ_LO_W]}
        ));
        num_piece_r[row][col][1][0] <= PIECE_PROD_W'(adj_neg_r[col]) * PIECE_PROD_W'($signed(
            {1'b0, adj_m[row][col][ADJ_LO_W-1:PIECE_W]}
        ));
        num_piece_r[row][col][1][1] <= PIECE_PROD_W'(adj_neg_r[col]) * PIECE_PROD_W'($signed(
            {1'b0, adj_m[row][col][PIECE_W-1:0]}
        ));
      end
    end
    k_max_r <= max3(pair_max_r[0], pair_max_r[1], pair_max_r[2]);
    edge_lhs_r <= EDGE_LHS_W'(trace_sq_r) * EDGE_LHS_W'(edge_lhs_coef_r);
    edge_rhs_part_r[0] <= RHS_PART_W'(adj_r[ADJ_SS] >>> ADJ_LO_W) * RHS_PART_W'($signed(
        {1'b0, edge_sq_r}
    ));
    edge_rhs_part_r[1] <= RHS_PART_W'($signed(
        {1'b0, adj_r[ADJ_SS][ADJ_LO_W-1:0]}
    )) * RHS_PART_W'($signed(
        {1'b0, edge_sq_r}
    ));
    part_exact_r <= sum_exact_r;
  end

  // JOINED PARTS
  logic signed [DET_PART_W-1:0] join_det_part_r[AXES][2];
  logic signed [NUM_PART_W-1:0] num_part_r[AXES][AXES][2];
  norm_mag_t join_k_max_r;
  logic [EDGE_LHS_W-1:0] join_edge_lhs_r;
  logic signed [RHS_PART_W-1:0] join_edge_rhs_part_r[2];
  grad_t [AXES-1:0] join_exact_r;

  always_ff @(posedge i_clk) begin
    for (int col = 0; col < AXES; col++) begin
      for (int row = 0; row < AXES; row++) begin
        for (int part = 0; part < 2; part++) begin
          num_part_r[row][col][part] <= (NUM_PART_W'(num_piece_r[row][col][part][0]) <<< PIECE_W) +
              NUM_PART_W'(num_piece_r[row][col][part][1]);
        end
      end
    end
    join_det_part_r      <= det_part_r;
    join_k_max_r         <= k_max_r;
    join_edge_lhs_r      <= edge_lhs_r;
    join_edge_rhs_part_r <= edge_rhs_part_r;
    join_exact_r         <= part_exact_r;
  end

  // TERMS
  wide_t det_term_r[AXES];
  wide_t num_term_r[AXES][AXES];
  logic [SQUARE_W-1:0] k_sq_r;
  norm_mag_t k_term_r;
  logic signed [EDGE_RHS_W-1:0] edge_rhs_r;
  logic signed [EDGE_RHS_W-1:0] edge_lhs_term_r;
  grad_t [AXES-1:0] term_exact_r;

  always_ff @(posedge i_clk) begin
    for (int col = 0; col < AXES; col++) begin
      det_term_r[col] <= (WIDE_W'(join_det_part_r[col][0]) <<< ADJ_LO_W) +
          WIDE_W'(join_det_part_r[col][1]);
      for (int row = 0; row < AXES; row++) begin
        num_term_r[row][col] <= (WIDE_W'(num_part_r[row][col][0]) <<< ADJ_LO_W) +
            WIDE_W'(num_part_r[row][col][1]);
      end
    end
    k_sq_r <= SQUARE_W'(join_k_max_r) * SQUARE_W'(join_k_max_r);
    k_term_r <= join_k_max_r;
    edge_rhs_r <= (EDGE_RHS_W'(join_edge_rhs_part_r[0]) <<< ADJ_LO_W) +
        EDGE_RHS_W'(join_edge_rhs_part_r[1]);
    edge_lhs_term_r <= EDGE_RHS_W'(join_edge_lhs_r);
    term_exact_r <= join_exact_r;
  end

  // DETERMINANT AND NUMERATORS
  wide_t det_r;
  wide_t num_r[AXES];
  logic [CUBE_PART_W-1:0] k_cube_part_r[2];
  logic edge_pass_det_r;
  grad_t [AXES-1:0] det_exact_r;

  always_ff @(posedge i_clk) begin
    det_r <= det_term_r[0] + det_term_r[1] + det_term_r[2];
    for (int row = 0; row < AXES; row++) begin
      num_r[row] <= num_term_r[row][0] + num_term_r[row][1] + num_term_r[row][2];
    end
    k_cube_part_r[0] <= CUBE_PART_W'(k_sq_r[SQUARE_W-1:NORM_W]) * CUBE_PART_W'(k_term_r);
    k_cube_part_r[1] <= CUBE_PART_W'(k_sq_r[NORM_W-1:0]) * CUBE_PART_W'(k_term_r);
    // dt > 0 needs no test of its own, since 16 E tr^2 is never negative.
    edge_pass_det_r <= edge_lhs_term_r < edge_rhs_r;
    det_exact_r <= term_exact_r;
  end

  // MAGNITUDE OF THE DETERMINANT
  recip_in_t det_abs_r;
  logic [CUBE_W-SINGULAR_SHIFT-1:0] cube_limit_r;  // k^3 >> 20
  logic [CUBE_W-1:0] k_cube;
  solve_side_t solve_side_r;

  assign k_cube = (CUBE_W'(k_cube_part_r[0]) << NORM_W) + CUBE_W'(k_cube_part_r[1]);

  always_ff @(posedge i_clk) begin
    det_abs_r <= det_r[WIDE_W-1] ? RECIP_IN_W'(-det_r) : RECIP_IN_W'(det_r);
    cube_limit_r <= (CUBE_W - SINGULAR_SHIFT)'(k_cube >> SINGULAR_SHIFT);
    solve_side_r.exact <= det_exact_r;
    solve_side_r.num <= {num_r[2], num_r[1], num_r[0]};
    solve_side_r.det_neg <= det_r[WIDE_W-1];
    solve_side_r.edge_pass <= edge_pass_det_r;
  end

  // RECIPROCAL
  logic recip_valid;
  recip_y_t recip_y;
  recip_p_t recip_p;
  logic [RECIP_LATENCY:1] singular_r;
  solve_side_t solve_delay_r[RECIP_LATENCY];

  skr_recip u_recip (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_flush(i_flush),
      .i_valid(valid_r[SOLVE_STAGE]),
      .i_a    (det_abs_r),
      .o_valid(recip_valid),
      .o_y    (recip_y),
      .o_p    (recip_p)
  );

  always_ff @(posedge i_clk) begin
    singular_r <= {singular_r[RECIP_LATENCY-1:1], RECIP_IN_W'(cube_limit_r) >= det_abs_r};
    solve_delay_r[0] <= solve_side_r;
    for (int stage = 1; stage < RECIP_LATENCY; stage++)
    solve_delay_r[stage] <= solve_delay_r[stage-1];
  end

  // OFFSET SCALING
  // |n| >= 2^(p + 2) is read from the bits at and above p + 2, without forming |n|.
  solve_side_t scale_side;
  wide_t sat_mask;
  logic [AXES-1:0] scale_sat;
  scaled_t [AXES-1:0] scale_u;

  assign scale_side = solve_delay_r[RECIP_LATENCY-1];

  always_comb begin
    sat_mask = ~(WIDE_W'(-1) << (recip_p + RECIP_P_W'(SAT_EXTRA)));
    for (int axis = 0; axis < AXES; axis++) begin
      if (scale_side.num[axis][WIDE_W-1]) begin
        scale_sat[axis] = (|(~scale_side.num[axis] & ~sat_mask)) || !(|(scale_side.num[axis] & sat_mask));
      end else begin
        scale_sat[axis] = |(scale_side.num[axis] & ~sat_mask);
      end
      scale_u[axis] = scaled_t'($signed({scale_side.num[axis], OFFSET_FRAC'(0)}) >>> recip_p);
    end
  end

  logic [AXES-1:0] scale_sat_r;
  logic [AXES-1:0] scale_num_neg_r;
  scaled_t [AXES-1:0] scale_u_r;
  logic scale_det_neg_r;
  logic [2*Y_HALF_W-1:0] scale_y_r;
  logic scale_singular_r;
  logic scale_edge_pass_r;
  grad_t [AXES-1:0] scale_exact_r;

  always_ff @(posedge i_clk) begin
    scale_sat_r <= scale_sat;
    for (int axis = 0; axis < AXES; axis++) scale_num_neg_r[axis] <= scale_side.num[axis][WIDE_W-1];
    scale_u_r         <= scale_u;
    scale_det_neg_r   <= scale_side.det_neg;
    scale_y_r         <= recip_y[2*Y_HALF_W-1:0];
    scale_singular_r  <= singular_r[RECIP_LATENCY];
    scale_edge_pass_r <= scale_side.edge_pass;
    scale_exact_r     <= scale_side.exact;
  end

  // SIGN
  scaled_t [AXES-1:0] sign_v_r;
  logic [AXES-1:0] sign_sat_r;
  logic [AXES-1:0] sign_neg_r;  // a saturated offset is negative
  logic [2*Y_HALF_W-1:0] sign_y_r;
  logic sign_singular_r;
  logic sign_edge_pass_r;
  grad_t [AXES-1:0] sign_exact_r;

  always_ff @(posedge i_clk) begin
    for (int axis = 0; axis < AXES; axis++) begin
      sign_v_r[axis]   <= scale_det_neg_r ? -scale_u_r[axis] : scale_u_r[axis];
      sign_neg_r[axis] <= scale_num_neg_r[axis] != scale_det_neg_r;
    end
    sign_sat_r       <= scale_sat_r;
    sign_y_r         <= scale_y_r;
    sign_singular_r  <= scale_singular_r;
    sign_edge_pass_r <= scale_edge_pass_r;
    sign_exact_r     <= scale_exact_r;
  end

  // QUOTIENT PRODUCTS
  localparam int unsigned QPART_W = SCALED_W + Y_HALF_W + 1;

  logic signed [QPART_W-1:0] quot_part_r[AXES][2];
  logic [AXES-1:0] quot_sat_r;
  logic [AXES-1:0] quot_neg_r;
  logic quot_singular_r;
  logic quot_edge_pass_r;
  grad_t [AXES-1:0] quot_exact_r;

  always_ff @(posedge i_clk) begin
    for (int axis = 0; axis < AXES; axis++) begin
      quot_part_r[axis][0] <= QPART_W'(sign_v_r[axis]) * QPART_W'($signed(
          {1'b0, sign_y_r[2*Y_HALF_W-1:Y_HALF_W]}
      ));
      quot_part_r[axis][1] <= QPART_W'(sign_v_r[axis]) * QPART_W'($signed(
          {1'b0, sign_y_r[Y_HALF_W-1:0]}
      ));
    end
    quot_sat_r       <= sign_sat_r;
    quot_neg_r       <= sign_neg_r;
    quot_singular_r  <= sign_singular_r;
    quot_edge_pass_r <= sign_edge_pass_r;
    quot_exact_r     <= sign_exact_r;
  end

  // QUOTIENT
  logic signed [PRODUCT_W-1:0] quot_sum[AXES];
  logic signed [QUOTIENT_W-1:0] quot_r[AXES];
  logic [AXES-1:0] sum_sat_r;
  logic [AXES-1:0] sum_neg_r;
  logic sum_singular_r;
  logic sum_edge_pass_r;
  grad_t [AXES-1:0] sum_grad_r;

  always_comb begin
    for (int axis = 0; axis < AXES; axis++) begin
      quot_sum[axis] = (PRODUCT_W'(quot_part_r[axis][0]) <<< Y_HALF_W) + PRODUCT_W'(quot_part_r[axis][1]);
    end
  end

  always_ff @(posedge i_clk) begin
    for (int axis = 0; axis < AXES; axis++) begin
      quot_r[axis] <= QUOTIENT_W'(quot_sum[axis] >>> RECIP_SEED_W);
    end
    sum_sat_r       <= quot_sat_r;
    sum_neg_r       <= quot_neg_r;
    sum_singular_r  <= quot_singular_r;
    sum_edge_pass_r <= quot_edge_pass_r;
    sum_grad_r      <= quot_exact_r;
  end

  // CLAMP
  localparam logic signed [QUOTIENT_W-1:0] LIMIT_HI = QUOTIENT_W'(OFFSET_LIMIT);
  localparam logic signed [QUOTIENT_W-1:0] LIMIT_LO = -QUOTIENT_W'(OFFSET_LIMIT);

  offset_t [AXES-1:0] offset_r;
  logic singular_out_r;
  logic edge_out_r;
  grad_t [AXES-1:0] grad_out_r;

  always_ff @(posedge i_clk) begin
    for (int axis = 0; axis < AXES; axis++) begin
      if (sum_sat_r[axis])
        offset_r[axis] <= sum_neg_r[axis] ? OFFSET_W'(LIMIT_LO) : OFFSET_W'(LIMIT_HI);
      else if (quot_r[axis] > LIMIT_HI) offset_r[axis] <= OFFSET_W'(LIMIT_HI);
      else if (quot_r[axis] < LIMIT_LO) offset_r[axis] <= OFFSET_W'(LIMIT_LO);
      else offset_r[axis] <= OFFSET_W'(quot_r[axis]);
    end
    singular_out_r <= sum_singular_r;
    edge_out_r     <= !sum_edge_pass_r;
    grad_out_r     <= sum_grad_r;
  end

  // VALID PIPELINE
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) valid_r <= '0;
    else valid_r <= {valid_r[LATENCY-1:1], i_valid};
  end

  assign o_valid    = valid_r[LATENCY];
  assign o_singular = singular_out_r;
  assign o_edge     = edge_out_r;
  assign o_offset   = offset_r;
  assign o_grad     = grad_out_r;

  // HELPERS
  function automatic mag_t magnitude(hess_t value);
    return value[HESS_W-1] ? MAG_W'(-value) : MAG_W'(value);
  endfunction

  function automatic norm_mag_t norm_magnitude(norm_t value);
    return value[NORM_W-1] ? NORM_W'(-value) : NORM_W'(value);
  endfunction

  function automatic norm_mag_t max3(norm_mag_t first, norm_mag_t second, norm_mag_t third);
    norm_mag_t larger;
    larger = (first > second) ? first : second;
    return (larger > third) ? larger : third;
  endfunction

  // ASSERTIONS
`ifndef SYNTHESIS
  a_recip_aligned :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
      recip_valid == valid_r[SOLVE_STAGE+RECIP_LATENCY])
  else $error("skr_refine_fit: reciprocal out of step with the fit");

  a_block_exponent :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
      valid_r[2] |-> block_shift <= SHIFT_W'(5))
  else $error("skr_refine_fit: block exponent above 5");

  a_recip_y_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
      recip_valid && !singular_r[RECIP_LATENCY] |-> recip_y[RECIP_Y_W-1] == 1'b0)
  else $error("skr_refine_fit: reciprocal of a regular determinant reached 2^24");
`endif

endmodule
