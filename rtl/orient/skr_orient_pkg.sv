// Widths, sizes and pipeline depths of the orientation unit.
package skr_orient_pkg;

  import skr_pkg::*;

  // LATTICE
  localparam int unsigned ORI_POINTS = 11;  // lattice points per axis
  localparam int unsigned ORI_GROUPS = 6;  // 2x2 groups per axis, point 11 unused
  localparam int unsigned ORI_LANES = 4;
  localparam int unsigned GROUP_W = 3;
  localparam int unsigned SPACING_W = 18;  // d_ori in Q.16
  localparam int unsigned SPACING_INDEX_W = 8;
  localparam int unsigned SUM2_W = SAMPLE_W + 1;  // two samples

  typedef logic [GROUP_W-1:0] group_t;
  typedef logic [SPACING_W-1:0] spacing_t;
  typedef logic [SUM2_W-1:0] sum2_t;

  // CELL WEIGHTS
  localparam int unsigned WEIGHT_W = 16;
  localparam int unsigned WEIGHT_INDEX_W = 5;  // 5 (|v| - 1/2) + |u| - 1/2
  localparam int unsigned WEIGHT_QUARTER = 5;  // rows and columns of one quadrant
  localparam logic [WEIGHT_INDEX_W-1:0] WEIGHT_NONE = 5'd24;  // corner entry, always 0

  typedef logic [WEIGHT_W-1:0] weight_t;
  typedef logic [WEIGHT_INDEX_W-1:0] weight_index_t;

  // Tag that travels beside the gradients through the CORDIC.
  typedef struct packed {
    logic last;  // last group of a keypoint
    weight_index_t [ORI_LANES-1:0] weight;
  } cell_tag_t;

  // HISTOGRAM
  localparam int unsigned BINS = 36;
  localparam int unsigned BIN_INDEX_W = 6;
  localparam int unsigned BIN_W = 27;
  localparam int unsigned SMOOTH_W = 29;
  localparam int unsigned VOTE_W = 21;  // (M w) >> 16
  localparam int unsigned POS_W = 22;  // 36 theta
  localparam int unsigned FRAC_W = 16;
  localparam int unsigned PROD_W = VOTE_W + WEIGHT_W;  // 37

  typedef logic [BIN_INDEX_W-1:0] bin_index_t;
  typedef logic [BIN_W-1:0] bin_t;
  typedef logic [SMOOTH_W-1:0] smooth_t;
  typedef logic [VOTE_W-1:0] vote_t;
  typedef logic [POS_W-1:0] pos_t;
  typedef bin_t [BINS-1:0] hist_t;
  typedef smooth_t [BINS-1:0] smooth_hist_t;

  // PEAKS
  localparam int unsigned MAX_PEAKS = BINS / 2;  // a peak exceeds its left neighbour
  localparam int unsigned PEAK_W = 8;
  localparam int unsigned NUM_W = SMOOTH_W + 1;  // hs[k + 1] - hs[k - 1]
  localparam int unsigned DEN_W = SMOOTH_W + 1;  // 2 hs[k] - hs[k - 1] - hs[k + 1]
  localparam int unsigned ALIGNED_W = 22;  // num 2^(20 - p)
  localparam int unsigned DELTA_W = 23;  // Q.20
  localparam int unsigned PLACE_W = 27;  // (k << 20) + delta
  localparam int unsigned DELTA_SHIFT = 25;
  localparam int unsigned ANGLE_FRAC = 20;
  localparam int unsigned ANGLE_SCALE = 58254;  // round(2^21 / 36)
  localparam int unsigned ANGLE_SHIFT = 25;
  localparam int unsigned JOB_DEPTH = 8;
  localparam int unsigned KP_DEPTH = 4;

  typedef logic signed [NUM_W-1:0] num_t;
  typedef logic [DEN_W-1:0] den_t;

  // Entry of the job queue. A drop entry stands for a keypoint without a peak.
  typedef struct packed {
    logic drop;
    logic last;
    logic [PEAK_W-1:0] peak;
    logic [15:0] angle;
  } job_entry_t;

endpackage
