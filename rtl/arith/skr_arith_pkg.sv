// Widths and latencies of the shared CORDIC and reciprocal square root units.
package skr_arith_pkg;

  // CORDIC
  localparam int unsigned GRAD_W = 20;  // du, dv
  localparam int unsigned MAG_W = 21;  // vectoring magnitude, gain included
  localparam int unsigned ANGLE_W = 16;  // 2 pi / 65536
  localparam int unsigned TRIG_W = 18;  // cs, sn in Q1.16
  localparam int unsigned VEC_XY_W = 25;
  localparam int unsigned ROT_XY_W = 18;
  localparam int unsigned CORDIC_Z_W = 21;  // 2 pi / 2^20
  localparam int unsigned VEC_PRE_SHIFT = 3;  // guard bits of x and y
  localparam int unsigned ANGLE_SHIFT = CORDIC_Z_W - 1 - ANGLE_W;  // 4
  localparam int unsigned CORDIC_LATENCY = skr_kp_tables_pkg::CORDIC_STEPS + 1;

  typedef logic signed [GRAD_W-1:0] grad_t;
  typedef logic [MAG_W-1:0] mag_t;
  typedef logic [ANGLE_W-1:0] angle_t;
  typedef logic signed [TRIG_W-1:0] trig_t;
  typedef logic signed [VEC_XY_W-1:0] vec_xy_t;
  typedef logic signed [ROT_XY_W-1:0] rot_xy_t;
  typedef logic signed [CORDIC_Z_W-1:0] cordic_z_t;

  // RECIPROCAL SQUARE ROOT
  localparam int unsigned RSQRT_IN_W = 40;
  localparam int unsigned RSQRT_Q_W = 5;  // q of 0 to 19
  localparam int unsigned RSQRT_M_W = 24;  // Q2.22
  localparam int unsigned RSQRT_Y_W = 24;  // Q.24, 1/2 to 1 for a nonzero input
  localparam int unsigned RSQRT_T_W = 24;  // (y y) >> 24
  localparam int unsigned RSQRT_U_W = 25;  // (m t) >> 22
  localparam int unsigned RSQRT_C_W = 26;  // 3 2^24 - u
  localparam int unsigned RSQRT_SEED_SHIFT = 8;
  localparam int unsigned RSQRT_NEWTON_STEPS = 2;
  localparam int unsigned RSQRT_NORM_LATENCY = 3;  // exponent, mantissa, seed
  localparam int unsigned RSQRT_NEWTON_LATENCY = 7;
  localparam int unsigned RSQRT_LATENCY = RSQRT_NORM_LATENCY
      + RSQRT_NEWTON_STEPS * RSQRT_NEWTON_LATENCY;  // 17

  typedef logic [RSQRT_IN_W-1:0] rsqrt_in_t;
  typedef logic [RSQRT_Q_W-1:0] rsqrt_q_t;
  typedef logic [RSQRT_M_W-1:0] rsqrt_m_t;
  typedef logic [RSQRT_Y_W-1:0] rsqrt_y_t;

endpackage
