// Cell gradients of the orientation lattice, four cells for every 2x2 group that returns.
module skr_orient_grad
  import skr_pkg::*;
  import skr_arith_pkg::grad_t;
  import skr_orient_pkg::*;
(
    input  logic                      i_clk,
    input  logic                      i_rst_n,
    input  logic                      i_flush,
    input  logic                      i_rsp_valid,
    input  win_rsp_t                  i_rsp,
    output logic                      o_valid,
    output grad_t     [ORI_LANES-1:0] o_du,
    output grad_t     [ORI_LANES-1:0] o_dv,
    output cell_tag_t                 o_tag
);

  localparam group_t LAST_GROUP = group_t'(ORI_GROUPS - 1);
  localparam int unsigned LINE_PAIRS = ORI_GROUPS;

  typedef sample_t [1:0] pair_t;

  // Corners of one cell: (a, b), (a + 1, b), (a, b + 1), (a + 1, b + 1)
  typedef struct packed {
    sample_t s11;
    sample_t s01;
    sample_t s10;
    sample_t s00;
  } corners_t;

  typedef struct packed {
    sum2_t right;  // s10 + s11
    sum2_t left;  // s00 + s01
    sum2_t bottom;  // s01 + s11
    sum2_t top;  // s00 + s10
  } cell_sums_t;

  // GROUP POSITION
  group_t column_r;
  group_t row_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      column_r <= '0;
      row_r    <= '0;
    end else if (i_rsp_valid) begin
      if (column_r == LAST_GROUP) begin
        column_r <= '0;
        row_r    <= (row_r == LAST_GROUP) ? '0 : row_r + 1'b1;
      end else begin
        column_r <= column_r + 1'b1;
      end
    end
  end

  // NEIGHBOUR SAMPLES
  // The line holds the lower row of the previous group row, one pair per group, so the
  // pair that leaves it lies right above the arriving group.
  pair_t   line_r                                      [LINE_PAIRS];
  pair_t   above;
  sample_t left_top_r;  // (2 column - 1, 2 row)
  sample_t left_bottom_r;  // (2 column - 1, 2 row + 1)
  sample_t above_left_r;  // (2 column - 1, 2 row - 1)

  assign above = line_r[0];

  always_ff @(posedge i_clk) begin
    if (i_rsp_valid) begin
      for (int pair = 0; pair < LINE_PAIRS - 1; pair++) line_r[pair] <= line_r[pair+1];
      line_r[LINE_PAIRS-1] <= {i_rsp[3], i_rsp[2]};
      left_top_r           <= i_rsp[1];
      left_bottom_r        <= i_rsp[3];
      above_left_r         <= above[1];
    end
  end

  // CELLS
  // Lanes 0 and 1 take the cells above the group's upper row and lanes 2 and 3 the
  // cells of its two rows, lanes 0 and 2 on the left of its first column.
  corners_t      [ORI_LANES-1:0] corners;
  logic          [ORI_LANES-1:0] lane_on;
  weight_index_t [ORI_LANES-1:0] weight_index;

  always_comb begin
    corners[0] = {i_rsp[0], left_top_r, above[0], above_left_r};
    corners[1] = {i_rsp[1], i_rsp[0], above[1], above[0]};
    corners[2] = {i_rsp[2], left_bottom_r, i_rsp[0], left_top_r};
    corners[3] = {i_rsp[3], i_rsp[2], i_rsp[1], i_rsp[0]};
  end

  always_comb begin
    for (int lane = 0; lane < ORI_LANES; lane++) begin
      automatic int cell_u = 2 * int'(column_r) - 1 + (lane % 2);
      automatic int cell_v = 2 * int'(row_r) - 1 + (lane / 2);
      automatic
      int
      quarter_u = (cell_u >= WEIGHT_QUARTER) ?
          cell_u - WEIGHT_QUARTER : WEIGHT_QUARTER - 1 - cell_u;
      automatic
      int
      quarter_v = (cell_v >= WEIGHT_QUARTER) ?
          cell_v - WEIGHT_QUARTER : WEIGHT_QUARTER - 1 - cell_v;
      lane_on[lane] = (cell_u >= 0) && (cell_u < ORI_POINTS - 1) && (cell_v >= 0) &&
          (cell_v < ORI_POINTS - 1);
      weight_index[lane] = lane_on[lane] ?
          WEIGHT_INDEX_W'(WEIGHT_QUARTER * quarter_v + quarter_u) : WEIGHT_NONE;
    end
  end

  // PAIR SUMS
  logic                       sums_valid_r;
  cell_sums_t [ORI_LANES-1:0] sums_r;
  cell_tag_t                  sums_tag_r;

  always_ff @(posedge i_clk) begin
    if (i_rsp_valid) begin
      for (int lane = 0; lane < ORI_LANES; lane++) begin
        if (lane_on[lane]) begin
          sums_r[lane].right  <= sum2_t'(corners[lane].s10) + sum2_t'(corners[lane].s11);
          sums_r[lane].left   <= sum2_t'(corners[lane].s00) + sum2_t'(corners[lane].s01);
          sums_r[lane].bottom <= sum2_t'(corners[lane].s01) + sum2_t'(corners[lane].s11);
          sums_r[lane].top    <= sum2_t'(corners[lane].s00) + sum2_t'(corners[lane].s10);
        end else begin
          sums_r[lane] <= '0;
        end
      end
      sums_tag_r.weight <= weight_index;
      sums_tag_r.last   <= (column_r == LAST_GROUP) && (row_r == LAST_GROUP);
    end
  end

  // DIFFERENCES
  logic                      grad_valid_r;
  grad_t     [ORI_LANES-1:0] du_r;
  grad_t     [ORI_LANES-1:0] dv_r;
  cell_tag_t                 grad_tag_r;

  always_ff @(posedge i_clk) begin
    if (sums_valid_r) begin
      for (int lane = 0; lane < ORI_LANES; lane++) begin
        du_r[lane] <= grad_t'(sums_r[lane].right) - grad_t'(sums_r[lane].left);
        dv_r[lane] <= grad_t'(sums_r[lane].bottom) - grad_t'(sums_r[lane].top);
      end
      grad_tag_r <= sums_tag_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      sums_valid_r <= 1'b0;
      grad_valid_r <= 1'b0;
    end else begin
      sums_valid_r <= i_rsp_valid;
      grad_valid_r <= sums_valid_r;
    end
  end

  assign o_valid = grad_valid_r;
  assign o_du    = du_r;
  assign o_dv    = dv_r;
  assign o_tag   = grad_tag_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  a_response_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush) i_rsp_valid |-> !$isunknown(
      i_rsp
  ))
  else $error("skr_orient_grad: unknown response");

  a_gradient_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush) o_valid |-> !$isunknown(
      {o_du, o_dv}
  ))
  else $error("skr_orient_grad: unknown gradient");
`endif

endmodule
