// Pipelined CORDIC in rotation mode, one cosine and sine pair per lane every clock.
module skr_cordic_rotate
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
    input  angle_t [LANES-1:0] i_angle,
    input  logic   [TAG_W-1:0] i_tag,
    output logic               o_valid,
    output trig_t  [LANES-1:0] o_cs,
    output trig_t  [LANES-1:0] o_sn,
    output logic   [TAG_W-1:0] o_tag
);

  typedef struct packed {
    logic      flip;  // negate the result
    rot_xy_t   x;
    rot_xy_t   y;
    cordic_z_t z;
  } rot_state_t;

  typedef struct packed {
    trig_t cs;
    trig_t sn;
  } rot_out_t;

  // Register s holds the result of iteration s, the last one the signed result.
  logic       [CORDIC_STEPS:0] valid_r;
  rot_state_t [     LANES-1:0] init;
  rot_state_t [     LANES-1:0] step_nxt[  CORDIC_STEPS];
  rot_state_t [     LANES-1:0] state_r [  CORDIC_STEPS];
  rot_out_t   [     LANES-1:0] out_nxt;
  rot_out_t   [     LANES-1:0] out_r;
  logic       [     TAG_W-1:0] tag_r   [CORDIC_STEPS+1];

  function automatic rot_state_t rotate_step(rot_state_t state, int step);
    rot_xy_t    x = state.x;
    rot_xy_t    y = state.y;
    cordic_z_t  z = state.z;
    rot_xy_t    x_shift = x >>> step;
    rot_xy_t    y_shift = y >>> step;
    cordic_z_t  atan = cordic_z_t'(CORDIC_ATAN[step]);
    rot_state_t next;
    next.flip = state.flip;
    if (z >= 0) begin
      next.x = x - y_shift;
      next.y = y + x_shift;
      next.z = z - atan;
    end else begin
      next.x = x + y_shift;
      next.y = y - x_shift;
      next.z = z + atan;
    end
    return next;
  endfunction

  // HALF-PLANE FOLD
  // An angle in the left half-plane is turned by pi, which flips bit 15, and
  // its result is negated at the end. The fold needs no adder, so iteration 0
  // shares the input clock.
  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      automatic angle_t angle = i_angle[lane];
      automatic logic flip = angle[ANGLE_W-1] ^ angle[ANGLE_W-2];
      automatic logic signed [ANGLE_W-1:0] half = {angle[ANGLE_W-1] ^ flip, angle[ANGLE_W-2:0]};
      init[lane].flip = flip;
      init[lane].x    = rot_xy_t'(CORDIC_GAIN_INV);
      init[lane].y    = '0;
      init[lane].z    = cordic_z_t'(half) <<< ANGLE_SHIFT;
    end
  end

  // ITERATIONS
  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      step_nxt[0][lane] = rotate_step(init[lane], 0);
    end
    for (int step = 1; step < CORDIC_STEPS; step++) begin
      for (int lane = 0; lane < LANES; lane++) begin
        step_nxt[step][lane] = rotate_step(state_r[step-1][lane], step);
      end
    end
  end

  // SIGN
  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      automatic logic flip = state_r[CORDIC_STEPS-1][lane].flip;
      automatic rot_xy_t x = state_r[CORDIC_STEPS-1][lane].x;
      automatic rot_xy_t y = state_r[CORDIC_STEPS-1][lane].y;
      out_nxt[lane].cs = trig_t'(flip ? -x : x);
      out_nxt[lane].sn = trig_t'(flip ? -y : y);
    end
  end

  // PIPELINE REGISTERS
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) valid_r <= '0;
    else valid_r <= {valid_r[CORDIC_STEPS-1:0], i_valid};
  end

  always_ff @(posedge i_clk) begin
    if (i_valid) begin
      state_r[0] <= step_nxt[0];
      tag_r[0]   <= i_tag;
    end
    for (int step = 1; step < CORDIC_STEPS; step++) begin
      if (valid_r[step-1]) begin
        state_r[step] <= step_nxt[step];
        tag_r[step]   <= tag_r[step-1];
      end
    end
    if (valid_r[CORDIC_STEPS-1]) begin
      out_r               <= out_nxt;
      tag_r[CORDIC_STEPS] <= tag_r[CORDIC_STEPS-1];
    end
  end

  // OUTPUTS
  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      o_cs[lane] = out_r[lane].cs;
      o_sn[lane] = out_r[lane].sn;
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
  else $error("skr_cordic_rotate: missing output");

  a_no_extra :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
      !i_valid |-> ##CORDIC_LATENCY !o_valid)
  else $error("skr_cordic_rotate: output without input");

  a_input_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush) i_valid |-> !$isunknown(
      i_angle
  ))
  else $error("skr_cordic_rotate: unknown angle");

  a_output_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush) o_valid |-> !$isunknown(
      {o_cs, o_sn}
  ))
  else $error("skr_cordic_rotate: unknown result");

  // Every component stays within 65540, a few LSBs past 2^16.
  for (genvar lane = 0; lane < LANES; lane++) begin : g_check
    a_unit_circle :
    assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
        o_valid |-> (o_cs[lane] <= trig_t'(65540)) && (o_cs[lane] >= -trig_t'(65540))
                 && (o_sn[lane] <= trig_t'(65540)) && (o_sn[lane] >= -trig_t'(65540)))
    else $error("skr_cordic_rotate: result off the unit circle");
  end
`endif

endmodule
