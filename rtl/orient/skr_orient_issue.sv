// Lattice set-up and window reads of the orientation unit, one 2x2 group per clock.
module skr_orient_issue
  import skr_pkg::*;
  import skr_orient_pkg::*;
  import skr_kp_tables_pkg::*;
(
    input  logic        i_clk,
    input  logic        i_rst_n,
    input  logic        i_flush,
    input  logic        i_kp_valid,
    output logic        o_kp_ready,
    // Only the lattice fields are read here.
    /* verilator lint_off UNUSEDSIGNAL */
    input  keypoint_t   i_kp,
    /* verilator lint_on UNUSEDSIGNAL */
    input  stored_row_t i_first_row,
    input  logic        i_accept_ok,  // the keypoint queue has room
    input  logic        i_start_ok,   // the histograms can take one more keypoint
    output logic        o_start,
    output logic        o_win_valid,
    input  logic        i_win_ready,
    output win_req_t    o_win_req
);

  localparam int unsigned OFFSET_SHIFT = 4;  // Q.20 offset to Q.16
  localparam int unsigned LATTICE_FRAC = 16;
  localparam int unsigned SCALE_ROUND = 64;
  localparam int unsigned SCALE_SHIFT = 7;
  localparam int unsigned SCALE_SUM_W = 17;
  localparam group_t LAST_GROUP = group_t'(ORI_GROUPS - 1);

  // PREPARATION
  logic                                   accept;
  logic                                   prep_fields_r;
  logic                                   prep_centre_r;
  logic                                   prep_ready_r;
  dim_t                                   kp_x_r;
  dim_t                                   kp_y_r;
  offset_t                                kp_offset_x_r;
  offset_t                                kp_offset_y_r;
  logic     [                       15:0] kp_scale_r;
  logic     [                        1:0] kp_level_r;
  logic     [                        1:0] centre_level_r;
  logic     [                        1:0] start_level_r;

  // The rounding bits of the scale fall away in the shift.
  /* verilator lint_off UNUSEDSIGNAL */
  logic     [            SCALE_SUM_W-1:0] scale_sum;
  /* verilator lint_on UNUSEDSIGNAL */
  logic     [SCALE_SUM_W-SCALE_SHIFT-1:0] spacing_index;
  lattice_t                               centre_x;
  lattice_t                               centre_y;
  lattice_t                               centre_x_r;
  lattice_t                               centre_y_r;
  spacing_t                               spacing_r;
  lattice_t                               start_x0_r;  // lattice column 0
  lattice_t                               start_x1_r;  // lattice column 1
  lattice_t                               start_y0_r;
  lattice_t                               start_y1_r;
  lattice_t                               step_r;  // two lattice steps

  assign o_kp_ready = !(prep_fields_r || prep_centre_r || prep_ready_r) && i_accept_ok;
  assign accept = i_kp_valid && o_kp_ready;

  always_ff @(posedge i_clk) begin
    if (accept) begin
      kp_x_r        <= i_kp.x_fin;
      kp_y_r        <= i_kp.y_fin;
      kp_offset_x_r <= i_kp.offset_x;
      kp_offset_y_r <= i_kp.offset_y;
      kp_scale_r    <= i_kp.scale;
      kp_level_r    <= i_kp.level;
    end
  end

  // Centre and spacing
  assign scale_sum = SCALE_SUM_W'(kp_scale_r) + SCALE_SUM_W'(SCALE_ROUND);
  assign spacing_index = scale_sum[SCALE_SUM_W-1:SCALE_SHIFT];
  assign centre_x = (lattice_t'(kp_x_r) <<< LATTICE_FRAC) + (lattice_t'(kp_offset_x_r) >>> OFFSET_SHIFT);
  assign centre_y = (lattice_t'(kp_y_r) <<< LATTICE_FRAC) + (lattice_t'(kp_offset_y_r) >>> OFFSET_SHIFT);

  always_ff @(posedge i_clk) begin
    if (prep_fields_r) begin
      centre_x_r <= centre_x;
      centre_y_r <= centre_y;
      spacing_r <= ORI_SPACING[spacing_index[SPACING_INDEX_W-1:0]];
      centre_level_r <= kp_level_r;
    end
  end

  // Corner of the lattice
  always_ff @(posedge i_clk) begin
    if (prep_centre_r) begin
      start_x0_r    <= centre_x_r - (lattice_t'(spacing_r) <<< 2) - lattice_t'(spacing_r);
      start_x1_r    <= centre_x_r - (lattice_t'(spacing_r) <<< 2);
      start_y0_r    <= centre_y_r - (lattice_t'(spacing_r) <<< 2) - lattice_t'(spacing_r);
      start_y1_r    <= centre_y_r - (lattice_t'(spacing_r) <<< 2);
      step_r        <= lattice_t'(spacing_r) <<< 1;
      start_level_r <= centre_level_r;
    end
  end

  // REQUESTS
  logic              issuing_r;
  group_t            column_r;
  group_t            row_r;
  lattice_t          row_x0_r;
  lattice_t          row_x1_r;
  lattice_t          px0_r;
  lattice_t          px1_r;
  lattice_t          py0_r;
  lattice_t          py1_r;
  lattice_t          step_issue_r;
  logic        [1:0] level_r;
  stored_row_t       first_row_r;
  logic              fire;
  logic              last_fire;

  assign fire = issuing_r && i_win_ready;
  assign last_fire = fire && (column_r == LAST_GROUP) && (row_r == LAST_GROUP);
  assign o_start = prep_ready_r && i_start_ok && (!issuing_r || last_fire);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      prep_fields_r <= 1'b0;
      prep_centre_r <= 1'b0;
      prep_ready_r  <= 1'b0;
      issuing_r     <= 1'b0;
      column_r      <= '0;
      row_r         <= '0;
    end else begin
      prep_fields_r <= accept;
      prep_centre_r <= prep_fields_r;
      prep_ready_r  <= prep_centre_r || (prep_ready_r && !o_start);
      if (o_start) begin
        issuing_r <= 1'b1;
        column_r  <= '0;
        row_r     <= '0;
      end else if (fire) begin
        if (column_r == LAST_GROUP) begin
          column_r <= '0;
          row_r    <= row_r + 1'b1;
          if (row_r == LAST_GROUP) issuing_r <= 1'b0;
        end else begin
          column_r <= column_r + 1'b1;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (o_start) begin
      row_x0_r     <= start_x0_r;
      row_x1_r     <= start_x1_r;
      px0_r        <= start_x0_r;
      px1_r        <= start_x1_r;
      py0_r        <= start_y0_r;
      py1_r        <= start_y1_r;
      step_issue_r <= step_r;
      level_r      <= start_level_r;
      first_row_r  <= i_first_row;
    end else if (fire) begin
      if (column_r == LAST_GROUP) begin
        px0_r <= row_x0_r;
        px1_r <= row_x1_r;
        py0_r <= py0_r + step_issue_r;
        py1_r <= py1_r + step_issue_r;
      end else begin
        px0_r <= px0_r + step_issue_r;
        px1_r <= px1_r + step_issue_r;
      end
    end
  end

  // Points (i, j), (i + 1, j), (i, j + 1), (i + 1, j + 1)
  assign o_win_valid         = issuing_r;
  assign o_win_req.first_row = first_row_r;
  assign o_win_req.level     = level_r;
  assign o_win_req.px[0]     = px0_r;
  assign o_win_req.px[1]     = px1_r;
  assign o_win_req.px[2]     = px0_r;
  assign o_win_req.px[3]     = px1_r;
  assign o_win_req.py[0]     = py0_r;
  assign o_win_req.py[1]     = py0_r;
  assign o_win_req.py[2]     = py1_r;
  assign o_win_req.py[3]     = py1_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  a_request_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
      o_win_valid && !i_win_ready && i_rst_n && !i_flush |=> o_win_valid && $stable(
      o_win_req
  ))
  else $error("skr_orient_issue: request changed before it was taken");

  a_spacing_index :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
      prep_fields_r |-> spacing_index[SCALE_SUM_W-SCALE_SHIFT-1:SPACING_INDEX_W] == '0)
  else $error("skr_orient_issue: spacing index beyond the table");

  a_level :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush) accept |-> i_kp.level != 2'd0)
  else $error("skr_orient_issue: keypoint level outside 1 to 3");

  a_request_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush) o_win_valid |-> !$isunknown(
      o_win_req
  ))
  else $error("skr_orient_issue: unknown request");
`endif

endmodule
