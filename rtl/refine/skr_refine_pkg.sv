// Types and sizes of the refiner and the reciprocal unit.
package skr_refine_pkg;

  import skr_pkg::*;

  // RECIPROCAL
  localparam int unsigned RECIP_IN_W = 49;
  localparam int unsigned RECIP_Y_W = 25;  // Q1.24, 2^25 - 1 for a zero input
  localparam int unsigned RECIP_P_W = 6;
  localparam int unsigned RECIP_M_W = 24;  // Q1.23 mantissa
  localparam int unsigned RECIP_SEED_W = 24;  // table entry << 8, every estimate below 2^24
  localparam int unsigned RECIP_STEPS = 2;
  localparam int unsigned RECIP_LATENCY = 13;
  localparam int unsigned RECIP_HALF_W = 12;  // low part of a split multiply operand

  typedef logic [RECIP_IN_W-1:0] recip_in_t;
  typedef logic [RECIP_Y_W-1:0] recip_y_t;
  typedef logic [RECIP_P_W-1:0] recip_p_t;
  typedef logic [RECIP_M_W-1:0] recip_m_t;
  typedef logic [RECIP_SEED_W-1:0] recip_est_t;

  typedef struct packed {
    recip_m_t m;
    recip_p_t p;
    logic     zero;
  } recip_side_t;

  // FIT OPERANDS
  localparam int unsigned AXES = 3;  // x, y, s
  localparam int unsigned PAIRS = 3;  // xy, xs, ys
  localparam int unsigned GRAD_W = 19;
  localparam int unsigned HESS_W = 21;
  localparam int unsigned MAG_W = 20;  // magnitude of any R or K entry
  localparam int unsigned NORM_W = 16;
  localparam int unsigned SHIFT_W = 3;  // e is at most 5
  localparam int unsigned ADJ_W = 33;
  localparam int unsigned WIDE_W = 49;
  localparam int unsigned CUBE_W = 46;  // k^3
  localparam int unsigned ADJ_LO_W = 16;  // low part of a split adjugate entry
  localparam int unsigned SINGULAR_SHIFT = 20;

  typedef logic signed [GRAD_W-1:0] grad_t;
  typedef logic signed [HESS_W-1:0] hess_t;
  typedef logic [MAG_W-1:0] mag_t;
  typedef logic signed [NORM_W-1:0] norm_t;
  typedef logic [NORM_W-1:0] norm_mag_t;
  typedef logic signed [ADJ_W-1:0] adj_t;
  typedef logic signed [WIDE_W-1:0] wide_t;
  typedef logic [SHIFT_W-1:0] shift_t;

  // Pair index: 0 xy, 1 xs, 2 ys.
  localparam int unsigned PAIR_XY = 0;
  localparam int unsigned PAIR_XS = 1;
  localparam int unsigned PAIR_YS = 2;
  localparam int unsigned AXIS_X = 0;
  localparam int unsigned AXIS_Y = 1;
  localparam int unsigned AXIS_S = 2;

  // Samples of one fit around its centre. Corner [p] holds D(+,+), D(+,-), D(-,+),
  // D(-,-) of pair p in entries 0 to 3, the first sign along the pair's first axis.
  typedef struct packed {
    dog_t [PAIRS-1:0][3:0] corner;
    dog_t [AXES-1:0] plus;
    dog_t [AXES-1:0] minus;
    dog_t centre;
  } stencil_t;

  // Values that wait beside the reciprocal.
  typedef struct packed {
    grad_t [AXES-1:0] exact;
    wide_t [AXES-1:0] num;
    logic det_neg;
    logic edge_pass;
  } solve_side_t;

  // OFFSETS
  localparam int unsigned SCALED_W = 24;  // u and v
  localparam int unsigned OFFSET_FRAC = 20;
  localparam int unsigned OFFSET_LIMIT = 1 << 21;
  localparam int unsigned MOVE_LIMIT = 1 << 19;

  typedef logic signed [SCALED_W-1:0] scaled_t;
  typedef logic signed [1:0] move_t;  // -1, 0 or 1 sample
  typedef move_t [AXES-1:0] move_vec_t;

  // RESPONSE AND TESTS
  localparam int unsigned SUM_W = 42;
  localparam int unsigned RESP_W = 24;  // Q18.6
  localparam int unsigned EDGE_W = 8;
  localparam int unsigned EDGE_SQ_W = 17;  // (E + 16)^2
  localparam int unsigned EDGE_LHS_W = 45;  // 16 E tr^2
  localparam int unsigned EDGE_RHS_W = 50;  // (E + 16)^2 dt

  typedef logic signed [RESP_W-1:0] resp_t;

  // PIPELINE
  localparam int unsigned FIT_LATENCY = 28;
  localparam int unsigned RESP_LATENCY = 5;

  // SLOTS
  localparam int unsigned NUM_SLOTS = 64;
  localparam int unsigned SLOT_W = $clog2(NUM_SLOTS);
  localparam int unsigned SNAPSHOT_DEPTH = 32;  // a snapshot is read once, as its first fit leaves
  localparam int unsigned SNAPSHOT_ADDR_W = $clog2(SNAPSHOT_DEPTH);
  typedef logic [SLOT_W-1:0] slot_t;

  // SNAPSHOTS
  // No stencil reads the eight corners of the box, since a fit offsets at most two axes
  // from a centre moved by at most one sample, so the store leaves them out.
  localparam int unsigned SNAPSHOT_SAMPLES = BOX * BOX * BOX - 8;
  typedef dog_t [SNAPSHOT_SAMPLES-1:0] snapshot_t;

  function automatic logic box_corner(int level, int row, int col);
    return (level % (BOX - 1) == 0) && (row % (BOX - 1) == 0) && (col % (BOX - 1) == 0);
  endfunction

  function automatic snapshot_t snapshot_of(dog_box_t box);
    snapshot_t snapshot;
    int sample;
    sample = 0;
    for (int level = 0; level < BOX; level++) begin
      for (int row = 0; row < BOX; row++) begin
        for (int col = 0; col < BOX; col++) begin
          if (!box_corner(level, row, col)) begin
            snapshot[sample] = box[level][row][col];
            sample = sample + 1;
          end
        end
      end
    end
    return snapshot;
  endfunction

  function automatic dog_box_t box_of(snapshot_t snapshot);
    dog_box_t box;
    int sample;
    sample = 0;
    for (int level = 0; level < BOX; level++) begin
      for (int row = 0; row < BOX; row++) begin
        for (int col = 0; col < BOX; col++) begin
          if (box_corner(level, row, col)) begin
            box[level][row][col] = '0;
          end else begin
            box[level][row][col] = snapshot[sample];
            sample = sample + 1;
          end
        end
      end
    end
    return box;
  endfunction

  // OUTCOME
  typedef enum logic [2:0] {
    REFINE_ACCEPTED = 3'd0,
    REFINE_CONTRAST = 3'd1,
    REFINE_EDGE     = 3'd2,
    REFINE_SINGULAR = 3'd3,
    REFINE_UNSTABLE = 3'd4
  } refine_outcome_e;

  // One result per candidate. The keypoint is defined for accepted, contrast and edge outcomes.
  typedef struct packed {
    refine_outcome_e outcome;
    logic [1:0] level_det;  // detected level
    keypoint_t kp;
  } refine_res_t;

  // Side data of one fit, delayed beside the datapath.
  typedef struct packed {
    slot_t slot;
    logic second;
    logic reissued;  // first fit whose second fit is under way
    move_vec_t move;
    logic minimum;
    logic [1:0] octave;
    logic [1:0] level;
    dim_t y;
    dim_t x;
    dog_t centre;
  } fit_tag_t;

  // Values that every response stage passes on.
  typedef struct packed {
    fit_tag_t tag;
    logic singular;
    logic edge_fail;
    move_vec_t step;
    offset_t [AXES-1:0] offset;
  } resp_side_t;

  // Move of one offset component: one sample toward it beyond one half.
  function automatic move_t move_of(offset_t offset);
    if (offset > $signed(OFFSET_W'(MOVE_LIMIT))) return 2'sd1;
    if (offset < -$signed(OFFSET_W'(MOVE_LIMIT))) return -2'sd1;
    return 2'sd0;
  endfunction

endpackage
