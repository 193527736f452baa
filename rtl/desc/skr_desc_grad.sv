// Cell gradients of the descriptor lattice, four lanes a clock, into the vectoring CORDIC.
module skr_desc_grad
  import skr_pkg::*;
  import skr_arith_pkg::*;
  import skr_desc_pkg::*;
(
    input  logic                  i_clk,
    input  logic                  i_rst_n,
    input  logic                  i_flush,
    input  logic                  i_rsp_valid,
    input  win_rsp_t              i_rsp,
    output logic                  o_valid,
    output mag_t      [LANES-1:0] o_mag,
    output angle_t    [LANES-1:0] o_angle,
    output cell_tag_t             o_tag,
    output logic                  o_idle
);

  localparam int unsigned SUM_W = SAMPLE_W + 1;
  localparam group_t LAST_GROUP = group_t'(GROUPS - 1);

  typedef logic [SUM_W-1:0] pair_sum_t;

  // Samples of one cell, named by their lattice offset (i, j).
  typedef struct packed {
    sample_t s00;
    sample_t s10;
    sample_t s01;
    sample_t s11;
  } cell_t;

  typedef struct packed {
    pair_sum_t left;  // column i
    pair_sum_t right;  // column i + 1
    pair_sum_t top;  // row j
    pair_sum_t bottom;  // row j + 1
  } cell_sums_t;

  // RESPONSE REGISTER
  logic rsp_valid_r;
  win_rsp_t rsp_r;
  group_t gi_r;
  group_t gj_r;
  cell_tag_t rsp_tag_r;

  // LINE BUFFER AND CARRIES
  sample_t [GROUPS-1:0][1:0] line_r;  // bottom row of the previous group row, [group][column]
  sample_t carry_top_r;  // right column of the previous group
  sample_t carry_bottom_r;
  sample_t carry_up_r;  // right upper sample of the previous group

  cell_t [LANES-1:0] cells;
  logic sums_valid_r;
  cell_sums_t [LANES-1:0] sums_r;
  cell_tag_t sums_tag_r;
  logic grad_valid_r;
  grad_t [LANES-1:0] du_r;
  grad_t [LANES-1:0] dv_r;
  cell_tag_t grad_tag_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      rsp_valid_r <= 1'b0;
      gi_r        <= '0;
      gj_r        <= '0;
    end else begin
      rsp_valid_r <= i_rsp_valid;
      if (i_rsp_valid) begin
        if (gi_r == LAST_GROUP) begin
          gi_r <= '0;
          gj_r <= (gj_r == LAST_GROUP) ? '0 : gj_r + 1'b1;
        end else begin
          gi_r <= gi_r + 1'b1;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_rsp_valid) begin
      rsp_r <= i_rsp;
      rsp_tag_r.gi <= gi_r;
      rsp_tag_r.gj <= gj_r;
      rsp_tag_r.valid[0] <= (gi_r != LAST_GROUP) && (gj_r != LAST_GROUP);
      rsp_tag_r.valid[1] <= (gi_r != '0) && (gj_r != LAST_GROUP);
      rsp_tag_r.valid[2] <= (gi_r != LAST_GROUP) && (gj_r != '0);
      rsp_tag_r.valid[3] <= (gi_r != '0) && (gj_r != '0);
    end
  end

  // CELLS OF A GROUP
  // rsp_r holds points (i, j), (i + 1, j), (i, j + 1), (i + 1, j + 1) for
  // i = 2 gi and j = 2 gj. The line buffer gives row j - 1 of the same columns.
  always_comb begin
    automatic sample_t top0 = rsp_r[0];
    automatic sample_t top1 = rsp_r[1];
    automatic sample_t bottom0 = rsp_r[2];
    automatic sample_t bottom1 = rsp_r[3];
    automatic sample_t up0 = line_r[GROUPS-1][0];
    automatic sample_t up1 = line_r[GROUPS-1][1];
    cells[0] = '{s00: top0, s10: top1, s01: bottom0, s11: bottom1};
    cells[1] = '{s00: carry_top_r, s10: top0, s01: carry_bottom_r, s11: bottom0};
    cells[2] = '{s00: up0, s10: up1, s01: top0, s11: top1};
    cells[3] = '{s00: carry_up_r, s10: up0, s01: carry_top_r, s11: top0};
  end

  always_ff @(posedge i_clk) begin
    if (rsp_valid_r) begin
      line_r[0] <= {rsp_r[3], rsp_r[2]};
      for (int group = 1; group < GROUPS; group++) line_r[group] <= line_r[group-1];
      carry_top_r    <= rsp_r[1];
      carry_bottom_r <= rsp_r[3];
      carry_up_r     <= line_r[GROUPS-1][1];
    end
  end

  // PAIR SUMS
  always_ff @(posedge i_clk) begin
    if (rsp_valid_r) begin
      for (int lane = 0; lane < LANES; lane++) begin
        sums_r[lane].left   <= SUM_W'(cells[lane].s00) + SUM_W'(cells[lane].s01);
        sums_r[lane].right  <= SUM_W'(cells[lane].s10) + SUM_W'(cells[lane].s11);
        sums_r[lane].top    <= SUM_W'(cells[lane].s00) + SUM_W'(cells[lane].s10);
        sums_r[lane].bottom <= SUM_W'(cells[lane].s01) + SUM_W'(cells[lane].s11);
      end
      sums_tag_r <= rsp_tag_r;
    end
  end

  // DIFFERENCES
  // A lane without a cell sends a zero gradient, whose magnitude is zero.
  always_ff @(posedge i_clk) begin
    if (sums_valid_r) begin
      for (int lane = 0; lane < LANES; lane++) begin
        if (sums_tag_r.valid[lane]) begin
          du_r[lane] <= grad_t'(sums_r[lane].right) - grad_t'(sums_r[lane].left);
          dv_r[lane] <= grad_t'(sums_r[lane].bottom) - grad_t'(sums_r[lane].top);
        end else begin
          du_r[lane] <= '0;
          dv_r[lane] <= '0;
        end
      end
      grad_tag_r <= sums_tag_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      sums_valid_r <= 1'b0;
      grad_valid_r <= 1'b0;
    end else begin
      sums_valid_r <= rsp_valid_r;
      grad_valid_r <= sums_valid_r;
    end
  end

  // VECTORING
  skr_cordic_vector #(
      .LANES(LANES),
      .TAG_W($bits(cell_tag_t))
  ) u_vector (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_flush(i_flush),
      .i_valid(grad_valid_r),
      .i_du   (du_r),
      .i_dv   (dv_r),
      .i_tag  (grad_tag_r),
      .o_valid(o_valid),
      .o_mag  (o_mag),
      .o_angle(o_angle),
      .o_tag  (o_tag)
  );

  // Cells inside the CORDIC need no flag here, because the unit counts a job
  // as inside until its record leaves.
  assign o_idle = !rsp_valid_r && !sums_valid_r && !grad_valid_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  a_rsp_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush) i_rsp_valid |-> !$isunknown(
      i_rsp
  ))
  else $error("skr_desc_grad: unknown response");

  a_group_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
      gi_r <= LAST_GROUP && gj_r <= LAST_GROUP)
  else $error("skr_desc_grad: group counter out of range");

  a_grad_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush) grad_valid_r |-> !$isunknown(
      {du_r, dv_r, grad_tag_r}
  ))
  else $error("skr_desc_grad: unknown gradient");
`endif

endmodule
