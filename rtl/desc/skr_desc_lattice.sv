// Rotated descriptor lattice of each job and its window reads in 2x2 groups.
module skr_desc_lattice
  import skr_pkg::*;
  import skr_arith_pkg::*;
  import skr_kp_tables_pkg::*;
  import skr_desc_pkg::*;
(
    input  logic                      i_clk,
    input  logic                      i_rst_n,
    input  logic                      i_flush,
    // JOB
    input  logic                      i_job_valid,
    output logic                      o_job_ready,
    input  dim_t                      i_x,           // final integer position
    input  dim_t                      i_y,
    input  offset_t                   i_offset_x,
    input  offset_t                   i_offset_y,
    input  logic        [       15:0] i_scale,
    input  logic        [        1:0] i_level,
    input  angle_t                    i_angle,
    input  stored_row_t               i_first_row,
    // WINDOW READS
    output logic                      o_win_valid,
    input  logic                      i_win_ready,
    output win_req_t                  o_win_req,
    // HISTOGRAM ROWS FREED BY THE DRAIN
    input  logic        [        1:0] i_drain_job,   // jobs drained, modulo 4
    input  logic        [        2:0] i_drain_rows,  // rows of the next job already drained
    input  logic        [SPATIAL-1:0] i_row_free,    // merged rows the drain may write at once
    output logic                      o_idle
);

  localparam int unsigned CORDIC_MAG_W = TRIG_W - 1;
  localparam int unsigned PRODUCT_W = CORDIC_MAG_W + SPACING_W;
  localparam int unsigned FIXED_SHIFT = 16;
  localparam int unsigned CORNER_SHIFT = 3;  // 8 lattice steps from the centre
  localparam group_t LAST_GROUP = group_t'(GROUPS - 1);

  // SET-UP
  logic setup_busy_r;
  logic accept;
  lattice_t centre_x_r;
  lattice_t centre_y_r;
  spacing_t spacing_r;
  logic [1:0] level_r;
  logic [SPACING_INDEX_W:0] spacing_index;
  offset_t centre_offset_x;
  offset_t centre_offset_y;

  logic rotate_valid;
  trig_t [0:0] rotate_cs;
  trig_t [0:0] rotate_sn;
  logic [CORDIC_MAG_W-1:0] cs_magnitude;
  logic [CORDIC_MAG_W-1:0] sn_magnitude;
  logic [1:0] sign_r;  // cs, sn negative
  logic product_valid;
  logic [PRODUCT_W-1:0] cs_product;
  logic [PRODUCT_W-1:0] sn_product;

  logic axis_valid_r;
  axis_t ux_r;
  axis_t uy_r;
  logic corner_valid_r;
  lattice_t corner_dx_r;
  lattice_t corner_dy_r;
  logic params_valid_r;
  lattice_job_t params_r;

  // ISSUE
  logic issue_busy_r;
  logic [1:0] issue_job_r;  // jobs issued, modulo 4
  logic [1:0] job_distance;
  logic [SPATIAL-1:0] row_ready;
  logic rows_ready;
  group_t gi_r;
  group_t gj_r;
  logic [1:0] job_level_r;
  axis_t job_ux_r;
  axis_t job_uy_r;
  lattice_t diag_x_r;
  lattice_t diag_y_r;
  lattice_t cur_x_r;
  lattice_t cur_y_r;
  lattice_t row_x_r;
  lattice_t row_y_r;
  logic win_valid_r;
  win_req_t win_req_r;
  logic [2:0] rows_needed;
  logic output_free;
  logic issue;
  logic start;
  logic last_issue;
  win_req_t win_req_nxt;

  // JOB INTAKE
  assign o_job_ready = !setup_busy_r;
  assign accept = i_job_valid && !setup_busy_r;
  assign centre_offset_x = i_offset_x >>> CENTRE_SHIFT;
  assign centre_offset_y = i_offset_y >>> CENTRE_SHIFT;
  assign spacing_index = (SPACING_INDEX_W + 1)'((17'(i_scale) + 17'(SPACING_ROUND)) >> SPACING_SHIFT);

  always_ff @(posedge i_clk) begin
    if (accept) begin
      centre_x_r <= (lattice_t'(i_x) <<< 16) + lattice_t'(centre_offset_x);
      centre_y_r <= (lattice_t'(i_y) <<< 16) + lattice_t'(centre_offset_y);
      spacing_r  <= DESC_SPACING[spacing_index[SPACING_INDEX_W-1:0]];
      level_r    <= i_level;
    end
  end

  // ROTATION
  // The tag of a single job is not needed.
  /* verilator lint_off PINCONNECTEMPTY */
  skr_cordic_rotate #(
      .LANES(1),
      .TAG_W(1)
  ) u_rotate (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_flush(i_flush),
      .i_valid(accept),
      .i_angle(i_angle),
      .i_tag  (1'b0),
      .o_valid(rotate_valid),
      .o_cs   (rotate_cs),
      .o_sn   (rotate_sn),
      .o_tag  ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // AXES
  // The products are taken on magnitudes and negated afterwards, so the shift
  // floors a negative axis as the algorithm does.
  assign cs_magnitude = CORDIC_MAG_W'(rotate_cs[0] < 0 ? -rotate_cs[0] : rotate_cs[0]);
  assign sn_magnitude = CORDIC_MAG_W'(rotate_sn[0] < 0 ? -rotate_sn[0] : rotate_sn[0]);

  skr_mult_pipe #(
      .A_W    (CORDIC_MAG_W),
      .B_W    (SPACING_W),
      .SLICE_W(9)
  ) u_cs_product (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_flush(i_flush),
      .i_valid(rotate_valid),
      .i_a    (cs_magnitude),
      .i_b    (spacing_r),
      .o_valid(product_valid),
      .o_p    (cs_product)
  );

  // Both products share the valid of the first.
  /* verilator lint_off PINCONNECTEMPTY */
  skr_mult_pipe #(
      .A_W    (CORDIC_MAG_W),
      .B_W    (SPACING_W),
      .SLICE_W(9)
  ) u_sn_product (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_flush(i_flush),
      .i_valid(rotate_valid),
      .i_a    (sn_magnitude),
      .i_b    (spacing_r),
      .o_valid(),
      .o_p    (sn_product)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  always_ff @(posedge i_clk) begin
    if (rotate_valid) sign_r <= {rotate_cs[0] < 0, rotate_sn[0] < 0};
  end

  function automatic axis_t signed_axis(logic negative, logic [PRODUCT_W-1:0] product);
    logic signed [PRODUCT_W:0] value = $signed({1'b0, product});
    if (negative) value = -value;
    return axis_t'(value >>> FIXED_SHIFT);
  endfunction

  always_ff @(posedge i_clk) begin
    if (product_valid) begin
      ux_r <= signed_axis(sign_r[1], cs_product);
      uy_r <= signed_axis(sign_r[0], sn_product);
    end
  end

  // CORNER POINT
  // Point (0, 0) lies at the centre - 8 e_u - 8 e_v.
  always_ff @(posedge i_clk) begin
    if (axis_valid_r) begin
      corner_dx_r <= (lattice_t'(uy_r) - lattice_t'(ux_r)) <<< CORNER_SHIFT;
      corner_dy_r <= -((lattice_t'(uy_r) + lattice_t'(ux_r)) <<< CORNER_SHIFT);
    end
  end

  always_ff @(posedge i_clk) begin
    if (corner_valid_r) begin
      params_r.level <= level_r;
      params_r.x     <= centre_x_r + corner_dx_r;
      params_r.y     <= centre_y_r + corner_dy_r;
      params_r.ux    <= ux_r;
      params_r.uy    <= uy_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      setup_busy_r   <= 1'b0;
      axis_valid_r   <= 1'b0;
      corner_valid_r <= 1'b0;
      params_valid_r <= 1'b0;
    end else begin
      axis_valid_r   <= product_valid;
      corner_valid_r <= axis_valid_r;
      if (accept) setup_busy_r <= 1'b1;
      else if (start) setup_busy_r <= 1'b0;
      if (corner_valid_r) params_valid_r <= 1'b1;
      else if (start) params_valid_r <= 1'b0;
    end
  end

  // ISSUE CONTROL
  // Group row gj bins into spatial rows up to ((4 gj - 3) >> 3) + 1. Each of
  // them must be drained from the previous job, or be on its way: a merged row
  // that is free now lets the drain empty it within 9 clocks of the previous
  // job's last vote into it, and at least 36 groups follow that vote before this
  // group row reaches the histogram.
  always_comb begin
    case (gj_r)
      4'd0: rows_needed = 3'd1;
      4'd1, 4'd2: rows_needed = 3'd2;
      4'd3, 4'd4: rows_needed = 3'd3;
      default: rows_needed = 3'd4;
    endcase
  end

  assign job_distance = issue_job_r - i_drain_job;

  always_comb begin
    for (int row = 0; row < SPATIAL; row++) begin
      row_ready[row] = (job_distance == 2'd0)
          || (job_distance == 2'd1 && (3'(row) < i_drain_rows || i_row_free[row]))
          || 3'(row) >= rows_needed;
    end
  end

  assign rows_ready = &row_ready;
  assign output_free = !win_valid_r || i_win_ready;
  assign last_issue = issue && gi_r == LAST_GROUP && gj_r == LAST_GROUP;
  assign start = params_valid_r && (!issue_busy_r || last_issue);
  assign issue = issue_busy_r && output_free && rows_ready;

  // REQUEST POINTS
  // The last group of a row or column would reach point 17, one step past the
  // lattice. It reads a point of its own group instead, so no read leaves the
  // footprint that the window memory is sized for, and the sample is unused.
  always_comb begin
    automatic logic last_column = gi_r == LAST_GROUP;
    automatic logic last_row = gj_r == LAST_GROUP;
    win_req_nxt.first_row = i_first_row;
    win_req_nxt.level = job_level_r;
    win_req_nxt.px[0] = cur_x_r;
    win_req_nxt.py[0] = cur_y_r;
    win_req_nxt.px[1] = last_column ? cur_x_r : cur_x_r + lattice_t'(job_ux_r);
    win_req_nxt.py[1] = last_column ? cur_y_r : cur_y_r + lattice_t'(job_uy_r);
    win_req_nxt.px[2] = last_row ? cur_x_r : cur_x_r - lattice_t'(job_uy_r);
    win_req_nxt.py[2] = last_row ? cur_y_r : cur_y_r + lattice_t'(job_ux_r);
    if (last_column) begin
      win_req_nxt.px[3] = win_req_nxt.px[2];
      win_req_nxt.py[3] = win_req_nxt.py[2];
    end else if (last_row) begin
      win_req_nxt.px[3] = win_req_nxt.px[1];
      win_req_nxt.py[3] = win_req_nxt.py[1];
    end else begin
      win_req_nxt.px[3] = cur_x_r + diag_x_r;
      win_req_nxt.py[3] = cur_y_r + diag_y_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (start) begin
      job_level_r <= params_r.level;
      job_ux_r <= params_r.ux;
      job_uy_r <= params_r.uy;
      diag_x_r <= lattice_t'(params_r.ux) - lattice_t'(params_r.uy);
      diag_y_r <= lattice_t'(params_r.uy) + lattice_t'(params_r.ux);
      cur_x_r <= params_r.x;
      cur_y_r <= params_r.y;
      row_x_r <= params_r.x;
      row_y_r <= params_r.y;
    end else if (issue) begin
      if (gi_r == LAST_GROUP) begin
        cur_x_r <= row_x_r - (lattice_t'(job_uy_r) <<< 1);
        cur_y_r <= row_y_r + (lattice_t'(job_ux_r) <<< 1);
        row_x_r <= row_x_r - (lattice_t'(job_uy_r) <<< 1);
        row_y_r <= row_y_r + (lattice_t'(job_ux_r) <<< 1);
      end else begin
        cur_x_r <= cur_x_r + (lattice_t'(job_ux_r) <<< 1);
        cur_y_r <= cur_y_r + (lattice_t'(job_uy_r) <<< 1);
      end
    end
    if (issue) win_req_r <= win_req_nxt;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      issue_busy_r <= 1'b0;
      issue_job_r  <= '0;
      gi_r         <= '0;
      gj_r         <= '0;
      win_valid_r  <= 1'b0;
    end else begin
      if (issue) begin
        if (gi_r == LAST_GROUP) begin
          gi_r <= '0;
          gj_r <= gj_r + 1'b1;
        end else begin
          gi_r <= gi_r + 1'b1;
        end
      end
      if (last_issue) begin
        issue_busy_r <= 1'b0;
        issue_job_r  <= issue_job_r + 1'b1;
      end
      if (start) begin
        issue_busy_r <= 1'b1;
        gi_r         <= '0;
        gj_r         <= '0;
      end
      if (issue) win_valid_r <= 1'b1;
      else if (i_win_ready) win_valid_r <= 1'b0;
    end
  end

  assign o_win_valid = win_valid_r;
  assign o_win_req   = win_req_r;
  assign o_idle      = !setup_busy_r && !issue_busy_r && !win_valid_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  a_request_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
      o_win_valid && !i_win_ready && i_rst_n && !i_flush |=> o_win_valid && $stable(
      o_win_req
  ))
  else $error("skr_desc_lattice: request changed before it was taken");

  a_spacing_index :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
      accept |-> spacing_index < (SPACING_INDEX_W + 1)'(1 << SPACING_INDEX_W))
  else $error("skr_desc_lattice: scale beyond the spacing table");

  a_level :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush) accept |-> i_level != 2'd0)
  else $error("skr_desc_lattice: level outside 1 to 3");

  a_setup_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
      corner_valid_r |-> !params_valid_r)
  else $error("skr_desc_lattice: set-up overwrote waiting parameters");

  a_drain_behind :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush) job_distance <= 2'd2)
  else $error("skr_desc_lattice: drain more than two jobs behind");

  a_drain_rows :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush) i_drain_rows < 3'(SPATIAL))
  else $error("skr_desc_lattice: drain row count out of range");
`endif

endmodule
