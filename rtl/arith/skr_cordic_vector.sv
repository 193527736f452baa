// Pipelined CORDIC in vectoring mode, one gradient per lane every clock.
module skr_cordic_vector
  import skr_arith_pkg::*;
  import skr_kp_tables_pkg::*;
#(
    parameter int unsigned LANES = 1,
    parameter int unsigned TAG_W = 1
) (
    input  logic               i_clk,
    input  logic               i_rst_n,
    input  logic               i_flush,
    input  logic               i_valid,
    input  grad_t  [LANES-1:0] i_du,
    input  grad_t  [LANES-1:0] i_dv,
    input  logic   [TAG_W-1:0] i_tag,
    output logic               o_valid,
    output mag_t   [LANES-1:0] o_mag,
    output angle_t [LANES-1:0] o_angle,
    output logic   [TAG_W-1:0] o_tag
);

  typedef struct packed {
    vec_xy_t   x;
    vec_xy_t   y;
    cordic_z_t z;
  } vec_state_t;

  localparam cordic_z_t HALF_TURN = cordic_z_t'(1) <<< (CORDIC_Z_W - 2);
  localparam cordic_z_t ANGLE_ROUND = cordic_z_t'(1) <<< (ANGLE_SHIFT - 1);

  // Register 0 holds the pre-rotated vector, register s + 1 the result of iteration s.
  logic       [CORDIC_STEPS:0] valid_r;
  vec_state_t [     LANES-1:0] pre_nxt;
  vec_state_t [     LANES-1:0] step_nxt[  CORDIC_STEPS];
  vec_state_t [     LANES-1:0] state_r [CORDIC_STEPS+1];
  logic       [     TAG_W-1:0] tag_r   [CORDIC_STEPS+1];

  function automatic vec_state_t vector_step(vec_state_t state, int step);
    vec_xy_t    x = state.x;
    vec_xy_t    y = state.y;
    cordic_z_t  z = state.z;
    vec_xy_t    x_shift = x >>> step;
    vec_xy_t    y_shift = y >>> step;
    cordic_z_t  atan = cordic_z_t'(CORDIC_ATAN[step]);
    vec_state_t next;
    if (y >= 0) begin
      next.x = x + y_shift;
      next.y = y - x_shift;
      next.z = z + atan;
    end else begin
      next.x = x - y_shift;
      next.y = y + x_shift;
      next.z = z - atan;
    end
    return next;
  endfunction

  // PRE-ROTATION
  // The rounding constant of the output angle enters with the start angle, so
  // the last iteration register drives the outputs directly.
  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      automatic grad_t   du = i_du[lane];
      automatic grad_t   dv = i_dv[lane];
      automatic vec_xy_t x = vec_xy_t'(du) <<< VEC_PRE_SHIFT;
      automatic vec_xy_t y = vec_xy_t'(dv) <<< VEC_PRE_SHIFT;
      if (du < 0) begin
        pre_nxt[lane].x = -x;
        pre_nxt[lane].y = -y;
        pre_nxt[lane].z = HALF_TURN + ANGLE_ROUND;
      end else begin
        pre_nxt[lane].x = x;
        pre_nxt[lane].y = y;
        pre_nxt[lane].z = ANGLE_ROUND;
      end
    end
  end

  // ITERATIONS
  always_comb begin
    for (int step = 0; step < CORDIC_STEPS; step++) begin
      for (int lane = 0; lane < LANES; lane++) begin
        step_nxt[step][lane] = vector_step(state_r[step][lane], step);
      end
    end
  end

  // PIPELINE REGISTERS
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) valid_r <= '0;
    else valid_r <= {valid_r[CORDIC_STEPS-1:0], i_valid};
  end

  always_ff @(posedge i_clk) begin
    if (i_valid) begin
      state_r[0] <= pre_nxt;
      tag_r[0]   <= i_tag;
    end
    for (int step = 0; step < CORDIC_STEPS; step++) begin
      if (valid_r[step]) begin
        state_r[step+1] <= step_nxt[step];
        tag_r[step+1]   <= tag_r[step];
      end
    end
  end

  // OUTPUTS
  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      o_mag[lane]   = state_r[CORDIC_STEPS][lane].x[VEC_PRE_SHIFT+:MAG_W];
      o_angle[lane] = state_r[CORDIC_STEPS][lane].z[ANGLE_SHIFT+:ANGLE_W];
    end
  end

  assign o_valid = valid_r[CORDIC_STEPS];
  assign o_tag   = tag_r[CORDIC_STEPS];

  // ASSERTIONS
`ifndef SYNTHESIS
  // The antecedent samples the reset and the flush because disable iff reads their
  // current values, which may already be released in the clock that ignores i_valid.
  a_latency :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
      i_valid && i_rst_n && !i_flush |-> ##CORDIC_LATENCY o_valid)
  else $error("skr_cordic_vector: missing output");

  a_no_extra :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
      !i_valid |-> ##CORDIC_LATENCY !o_valid)
  else $error("skr_cordic_vector: output without input");

  a_input_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush) i_valid |-> !$isunknown(
      {i_du, i_dv}
  ))
  else $error("skr_cordic_vector: unknown gradient");

  a_output_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush) o_valid |-> !$isunknown(
      {o_mag, o_angle}
  ))
  else $error("skr_cordic_vector: unknown result");

  for (genvar lane = 0; lane < LANES; lane++) begin : g_check
    a_mag_fits :
    assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
        o_valid |-> !state_r[CORDIC_STEPS][lane].x[VEC_XY_W-1])
    else $error("skr_cordic_vector: magnitude beyond %0d bits", MAG_W);
  end
`endif

endmodule
