// Response, contrast test, moves and keypoint fields of one finished fit.
module skr_refine_resp
  import skr_pkg::*;
  import skr_refine_pkg::*;
(
    input  logic                 i_clk,
    input  logic                 i_rst_n,
    input  logic                 i_flush,
    input  logic      [    15:0] i_contrast,
    input  logic                 i_valid,
    input  fit_tag_t             i_tag,
    input  logic                 i_singular,
    input  logic                 i_edge,
    input  offset_t   [AXES-1:0] i_offset,
    input  grad_t     [AXES-1:0] i_grad,
    output logic                 o_valid,
    output fit_tag_t             o_tag,
    output logic                 o_singular,
    output logic                 o_edge,
    output logic                 o_contrast,  // fails the contrast test
    output move_vec_t            o_step,      // move asked by this fit
    output offset_t   [AXES-1:0] o_offset,
    output resp_t                o_response,
    output logic      [    15:0] o_scale,
    output logic      [    23:0] o_y,
    output logic      [    23:0] o_x,
    output dim_t                 o_y_fit,
    output dim_t                 o_x_fit,
    output logic      [     1:0] o_level
);

  localparam int unsigned LATENCY = RESP_LATENCY;
  localparam int unsigned O_LO_W = 11;  // offsets split at bit 11 for the products
  localparam int unsigned O_HI_W = OFFSET_W - O_LO_W;
  localparam int unsigned TERM_PART_W = GRAD_W + O_HI_W;
  localparam int unsigned ROUND_SHIFT = 17;
  localparam int unsigned POS_W = DIM_W + OFFSET_FRAC + 1;  // (x_f << 20) + o_x
  localparam int unsigned POS_SHIFTED_W = POS_W + 3;
  localparam int unsigned POS_ROUND_SHIFT = 8;
  localparam int unsigned SCALE_SUM_W = 2 + OFFSET_FRAC + 2;
  localparam int unsigned SCALE_SHIFT = 7;
  localparam int unsigned CENTRE_SHIFT = 6;  // 64 D
  localparam int unsigned LIMIT_W = RESP_W + 1;
  localparam logic signed [SUM_W-1:0] HALF_SUM = SUM_W'(1) <<< (ROUND_SHIFT - 1);

  logic [LATENCY:1] valid_r;

  // THRESHOLDS
  logic signed [LIMIT_W-1:0] limit_pos_r;  // 64 T_c
  logic signed [LIMIT_W-1:0] limit_neg_r;  // -64 T_c

  always_ff @(posedge i_clk) begin
    limit_pos_r <= LIMIT_W'({i_contrast, CENTRE_SHIFT'(0)});
    limit_neg_r <= -LIMIT_W'({i_contrast, CENTRE_SHIFT'(0)});
  end

  // PRODUCTS AND FINAL CENTRE
  logic signed [TERM_PART_W-1:0] part_r[AXES][2];
  resp_side_t part_side_r;
  dim_t part_x_fit_r;
  dim_t part_y_fit_r;
  logic [1:0] part_level_r;
  move_vec_t step;

  always_comb begin
    for (int axis = 0; axis < AXES; axis++) step[axis] = move_of(i_offset[axis]);
  end

  always_ff @(posedge i_clk) begin
    for (int axis = 0; axis < AXES; axis++) begin
      part_r[axis][0] <= TERM_PART_W'(i_grad[axis]) * TERM_PART_W'(i_offset[axis] >>> O_LO_W);
      part_r[axis][1] <= TERM_PART_W'(i_grad[axis]) * TERM_PART_W'($signed(
          {1'b0, i_offset[axis][O_LO_W-1:0]}
      ));
    end
    part_side_r.tag       <= i_tag;
    part_side_r.singular  <= i_singular;
    part_side_r.edge_fail <= i_edge;
    part_side_r.step      <= step;
    part_side_r.offset    <= i_offset;
    part_x_fit_r          <= i_tag.x + DIM_W'(i_tag.move[AXIS_X]);
    part_y_fit_r          <= i_tag.y + DIM_W'(i_tag.move[AXIS_Y]);
    part_level_r          <= i_tag.level + 2'(i_tag.move[AXIS_S]);
  end

  // TERMS AND UNROUNDED POSITION
  logic signed [SUM_W-1:0] term_r[AXES];
  resp_side_t term_side_r;
  logic signed [POS_W-1:0] term_pos_r[2];
  logic [SCALE_SUM_W-1:0] term_scale_r;
  dim_t term_x_fit_r;
  dim_t term_y_fit_r;
  logic [1:0] term_level_r;

  always_ff @(posedge i_clk) begin
    for (int axis = 0; axis < AXES; axis++) begin
      term_r[axis] <= (SUM_W'(part_r[axis][0]) <<< O_LO_W) + SUM_W'(part_r[axis][1]);
    end
    term_pos_r[0] <= $signed(
        {1'b0, part_x_fit_r, OFFSET_FRAC'(0)}
    ) + POS_W'(part_side_r.offset[AXIS_X]);
    term_pos_r[1] <= $signed(
        {1'b0, part_y_fit_r, OFFSET_FRAC'(0)}
    ) + POS_W'(part_side_r.offset[AXIS_Y]);
    term_scale_r <= SCALE_SUM_W'({part_level_r, OFFSET_FRAC'(0)}) +
        SCALE_SUM_W'(part_side_r.offset[AXIS_S]) + SCALE_SUM_W'(1 << (SCALE_SHIFT - 1));
    term_side_r <= part_side_r;
    term_x_fit_r <= part_x_fit_r;
    term_y_fit_r <= part_y_fit_r;
    term_level_r <= part_level_r;
  end

  // SUM AND FIELDS
  logic signed [SUM_W-1:0] sum_r;  // S + 2^16
  resp_side_t sum_side_r;
  logic [23:0] sum_pos_r[2];
  logic [15:0] sum_scale_r;
  dim_t sum_x_fit_r;
  dim_t sum_y_fit_r;
  logic [1:0] sum_level_r;
  logic [POS_SHIFTED_W-1:0] pos_shifted[2];

  always_comb begin
    for (int axis = 0; axis < 2; axis++) begin
      pos_shifted[axis] = POS_SHIFTED_W'(term_pos_r[axis]) << term_side_r.tag.octave;
    end
  end

  always_ff @(posedge i_clk) begin
    sum_r <= term_r[0] + term_r[1] + term_r[2] + HALF_SUM;
    for (int axis = 0; axis < 2; axis++) begin
      sum_pos_r[axis] <= 24'((pos_shifted[axis] + POS_SHIFTED_W'(1 << (POS_ROUND_SHIFT - 1))) >>
          POS_ROUND_SHIFT);
    end
    sum_scale_r <= 16'(term_scale_r >> SCALE_SHIFT);
    sum_side_r  <= term_side_r;
    sum_x_fit_r <= term_x_fit_r;
    sum_y_fit_r <= term_y_fit_r;
    sum_level_r <= term_level_r;
  end

  // RESPONSE
  resp_t resp_r;
  resp_side_t resp_side_r;
  logic [23:0] resp_pos_r[2];
  logic [15:0] resp_scale_r;
  dim_t resp_x_fit_r;
  dim_t resp_y_fit_r;
  logic [1:0] resp_level_r;

  always_ff @(posedge i_clk) begin
    resp_r <= RESP_W'(RESP_W'(sum_side_r.tag.centre) <<< CENTRE_SHIFT) + RESP_W'(sum_r >>> ROUND_SHIFT);
    resp_side_r <= sum_side_r;
    resp_pos_r <= sum_pos_r;
    resp_scale_r <= sum_scale_r;
    resp_x_fit_r <= sum_x_fit_r;
    resp_y_fit_r <= sum_y_fit_r;
    resp_level_r <= sum_level_r;
  end

  // CONTRAST
  // |resp| < 64 T_c is tested against both signed limits to avoid forming |resp|.
  logic out_contrast_r;
  resp_t out_resp_r;
  resp_side_t out_side_r;
  logic [23:0] out_pos_r[2];
  logic [15:0] out_scale_r;
  dim_t out_x_fit_r;
  dim_t out_y_fit_r;
  logic [1:0] out_level_r;

  always_ff @(posedge i_clk) begin
    out_contrast_r <= resp_r[RESP_W-1] ? (LIMIT_W'(resp_r) > limit_neg_r) : (LIMIT_W'(resp_r) < limit_pos_r);
    out_resp_r <= resp_r;
    out_side_r <= resp_side_r;
    out_pos_r <= resp_pos_r;
    out_scale_r <= resp_scale_r;
    out_x_fit_r <= resp_x_fit_r;
    out_y_fit_r <= resp_y_fit_r;
    out_level_r <= resp_level_r;
  end

  // VALID PIPELINE
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) valid_r <= '0;
    else valid_r <= {valid_r[LATENCY-1:1], i_valid};
  end

  assign o_valid    = valid_r[LATENCY];
  assign o_tag      = out_side_r.tag;
  assign o_singular = out_side_r.singular;
  assign o_edge     = out_side_r.edge_fail;
  assign o_contrast = out_contrast_r;
  assign o_step     = out_side_r.step;
  assign o_offset   = out_side_r.offset;
  assign o_response = out_resp_r;
  assign o_scale    = out_scale_r;
  assign o_x        = out_pos_r[0];
  assign o_y        = out_pos_r[1];
  assign o_x_fit    = out_x_fit_r;
  assign o_y_fit    = out_y_fit_r;
  assign o_level    = out_level_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  a_sum_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
      valid_r[3] && sum_side_r.step == '0 |-> (sum_r >>> ROUND_SHIFT) == SUM_W'(RESP_W'(sum_r >>> ROUND_SHIFT)))
  else $error("skr_refine_resp: rounded sum overflows the response");
`endif

endmodule
