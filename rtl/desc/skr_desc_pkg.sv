// Sizes and types of the descriptor unit.
package skr_desc_pkg;

  import skr_pkg::*;
  import skr_arith_pkg::*;

  // LATTICE
  localparam int unsigned GROUPS = 9;  // 2x2 groups along each axis, the last one half outside
  localparam int unsigned GROUP_W = 4;
  localparam int unsigned AXIS_W = 20;  // e_u components, Q.16 octave pixels
  localparam int unsigned SPACING_W = 18;
  localparam int unsigned SPACING_INDEX_W = 8;
  localparam int unsigned CENTRE_SHIFT = 4;  // Q.20 offset to Q.16
  localparam int unsigned SPACING_ROUND = 64;
  localparam int unsigned SPACING_SHIFT = 7;

  typedef logic [GROUP_W-1:0] group_t;
  typedef logic signed [AXIS_W-1:0] axis_t;
  typedef logic [SPACING_W-1:0] spacing_t;

  // CELL LANES
  // Lane 0 takes cell (2 gi, 2 gj) of group (gi, gj), lane 1 the cell to its
  // left, lane 2 the cell above and lane 3 the cell above and to the left.
  localparam int unsigned LANES = 4;

  typedef struct packed {
    group_t           gj;
    group_t           gi;
    logic [LANES-1:0] valid;
  } cell_tag_t;

  // HISTOGRAM
  localparam int unsigned SPATIAL = 4;  // rows and columns
  localparam int unsigned ANGLE_BINS = 8;
  localparam int unsigned BINS = SPATIAL * SPATIAL * ANGLE_BINS;  // 128
  localparam int unsigned BIN_W = $clog2(BINS);
  localparam int unsigned SUB_BANKS = 8;  // parity of row, column and angle bin
  localparam int unsigned SUB_ENTRIES = BINS / SUB_BANKS;
  localparam int unsigned ENTRY_W = $clog2(SUB_ENTRIES);
  localparam int unsigned WEIGHT_W = 16;
  localparam int unsigned VOTE_W = MAG_W;  // V = (M W) >> 16
  localparam int unsigned FRAC_A_W = 13;
  localparam int unsigned EIGHTHS_W = 3;  // spatial weight, always odd
  localparam int unsigned PART_W = VOTE_W + 2 * EIGHTHS_W;  // V w_r w_c
  localparam int unsigned SPREAD_W = VOTE_W + FRAC_A_W;  // V f_a
  localparam int unsigned SPREAD_PART_W = SPREAD_W + 2 * EIGHTHS_W;

  // The largest magnitude (2^20.22) with the largest weight sum that one bin
  // collects bounds a lane histogram below 2^28.1 and the merged one below
  // 2^30.1, so the 35-bit accumulators of the algorithm never need their top bits.
  localparam int unsigned LANE_ACC_W = 29;
  localparam int unsigned HIST_W = 31;

  typedef logic [LANE_ACC_W-1:0] lane_acc_t;
  typedef logic [HIST_W-1:0] hist_t;

  // NORMALIZATION
  // Every pass handles one group of four consecutive elements per clock.
  localparam int unsigned PASS_WIDTH = 4;
  localparam int unsigned PASS_STEPS = BINS / PASS_WIDTH;  // 32
  localparam int unsigned STEP_W = $clog2(PASS_STEPS);
  localparam int unsigned STEPS_PER_ROW = PASS_STEPS / SPATIAL;  // 8
  localparam int unsigned NORM_W = 16;  // v_n
  localparam int unsigned SHIFT_W = 4;  // e of 0 to 15
  localparam int unsigned CLAMP_W = 14;  // a_n
  localparam int unsigned CLAMP_LIMIT = 13107;  // 0.2 in Q0.16
  localparam int unsigned BYTE_MAX = 255;
  localparam int unsigned SUM_V_W = 39;
  localparam int unsigned SUM_A_W = 35;

  typedef logic [NORM_W-1:0] norm_t;
  typedef logic [CLAMP_W-1:0] clamp_t;
  typedef logic [STEP_W-1:0] step_t;
  typedef hist_t [PASS_WIDTH-1:0] hist_group_t;

  // JOB GEOMETRY, SET-UP TO READ ISSUE
  typedef struct packed {
    logic [1:0] level;
    lattice_t   x;      // point (0, 0)
    lattice_t   y;
    axis_t      ux;     // e_u; e_v is (-uy, ux)
    axis_t      uy;
  } lattice_job_t;

endpackage
