// Shared types, limits and register map of the Sikar-SIFT engine.
package skr_pkg;

  // FRAME LIMITS
  localparam int unsigned MIN_FRAME_W = 64;
  localparam int unsigned MAX_FRAME_W = 3840;
  localparam int unsigned MIN_FRAME_H = 64;
  localparam int unsigned MAX_FRAME_H = 2160;
  localparam int unsigned MAX_OCTAVES = 4;

  // STRIPE GEOMETRY
  localparam int unsigned STRIPE_UNIT = 64;
  localparam int unsigned MAX_STRIPE_W = 512;
  localparam int unsigned HALO = 56;
  localparam int unsigned MAX_ROW_PIXELS = MAX_STRIPE_W + 2 * HALO;  // 624
  localparam int unsigned FILTER_REACH = 15;
  localparam int unsigned GAUSS_MARGIN = 40;  // filter output beyond the interior
  localparam int unsigned MAX_GAUSS_PIXELS = MAX_STRIPE_W + 2 * GAUSS_MARGIN;  // 592
  localparam int unsigned BORDER = 5;  // no candidate closer to a frame edge
  localparam int unsigned TILE_W = 64;
  localparam int unsigned TILE_H = 32;
  localparam int unsigned TILE_CAP = 16;

  // COORDINATES
  localparam int unsigned ROW_W = 13;
  localparam int unsigned COL_W = 13;
  localparam int unsigned DIM_W = 12;
  typedef logic signed [ROW_W-1:0] row_t;  // octave row, halo rows included
  typedef logic signed [COL_W-1:0] col_t;  // octave column, halo columns included
  typedef logic [DIM_W-1:0] dim_t;  // octave size or in-frame position

  // SAMPLES
  localparam int unsigned PIX_W = 16;
  localparam int unsigned NUM_LANES = 2;
  localparam int unsigned NUM_SCALES = 6;
  localparam int unsigned NUM_DOG = 5;
  localparam int unsigned DOG_W = 17;
  typedef logic [PIX_W-1:0] pix_t;
  typedef logic signed [DOG_W-1:0] dog_t;

  // KERNELS
  localparam int unsigned TAPS_HALF = 16;  // c0 (centre) to c15
  localparam int unsigned COEF_W = 17;
  localparam int unsigned NUM_BANKS = 2;  // octave 0, octaves 1 to 3
  localparam int unsigned KERNEL_SUM = 65536;
  typedef logic [COEF_W-1:0] coef_t;
  typedef coef_t [TAPS_HALF-1:0] kernel_t;
  typedef kernel_t [NUM_SCALES-1:0] kernel_bank_t;

  // FRONT FREEZE
  localparam int unsigned FREEZE_LAT = 2;  // request flop to stage hold, in clocks

  // INPUT FORMAT
  typedef enum logic [1:0] {
    FMT_8BIT  = 2'd0,
    FMT_10BIT = 2'd1,
    FMT_BASE  = 2'd2
  } fmt_e;

  // PIXEL STREAM
  typedef struct packed {
    logic sos;  // first pair of a stripe
    logic eos;  // last pair of a stripe
    logic sol;  // first pair of a row
    logic eol;  // last pair of a row
    dim_t x0;  // first interior column of the stripe
    dim_t xe;  // first column past the interior
    row_t row;
    col_t col;  // column of lane 0
    pix_t [NUM_LANES-1:0] pix;
  } pix_pair_t;

  // SCALE STREAM
  typedef struct packed {
    logic sos;
    logic eos;
    logic sol;
    logic eol;
    dim_t x0;
    dim_t xe;
    row_t row;
    col_t col;  // even column of lane 0
    pix_t [NUM_SCALES-1:0][NUM_LANES-1:0] g;
  } gauss_pair_t;

  // CANDIDATE SNAPSHOT
  localparam int unsigned BOX = 5;
  typedef dog_t [BOX-1:0][BOX-1:0][BOX-1:0] dog_box_t;  // [level][row][column], centre [2][2][2]
  typedef struct packed {
    logic [1:0] octave;
    logic [1:0] level;  // 1 to 3
    dim_t y;
    dim_t x;
    dog_box_t box;
  } cand_t;

  // RECORD
  localparam int unsigned HDR_BYTES = 16;
  localparam int unsigned DESC_BYTES = 128;
  localparam int unsigned REC_BYTES = HDR_BYTES + DESC_BYTES;  // 144
  localparam int unsigned BEAT_BYTES = 16;
  localparam int unsigned REC_BEATS = REC_BYTES / BEAT_BYTES;  // 9

  localparam int unsigned FLAG_MINIMUM = 1;
  localparam int unsigned FLAG_RELOCATED = 2;
  localparam int unsigned FLAG_NO_DESC = 3;

  // Byte 0 sits in the low bits of beat 0.
  typedef struct packed {
    logic [7:0]  flags;     // byte 15
    logic [7:0]  peak;      // byte 14, orientation peak index
    logic [3:0]  reserved;  // byte 13 bits 7:4
    logic [1:0]  level;     // byte 13 bits 3:2
    logic [1:0]  octave;    // byte 13 bits 1:0
    logic [23:0] response;  // bytes 10..12, signed Q18.6 DoG LSBs
    logic [15:0] angle;     // bytes 8..9, 2 pi / 65536 units
    logic [15:0] scale;     // bytes 6..7, interval Q3.13
    logic [23:0] y;         // bytes 3..5, frame pixels Q12.12
    logic [23:0] x;         // bytes 0..2, frame pixels Q12.12
  } rec_hdr_t;

  typedef logic [DESC_BYTES-1:0][7:0] desc_t;

  // AXI
  localparam int unsigned AXI_ADDR_W = 40;
  localparam int unsigned AXI_DATA_W = 128;
  localparam int unsigned AXI_STRB_W = AXI_DATA_W / 8;
  localparam int unsigned AXI_ID_W = 4;
  localparam int unsigned AXI_LEN_W = 8;
  localparam int unsigned AXI_MAX_BEATS = 16;
  localparam int unsigned AXI_MAX_READS = 8;
  localparam int unsigned AXI_BOUNDARY = 4096;
  localparam logic [1:0] AXI_BURST_INCR = 2'b01;
  localparam logic [2:0] AXI_SIZE_16B = 3'b100;
  localparam logic [1:0] AXI_RESP_OKAY = 2'b00;
  localparam logic [1:0] AXI_RESP_EXOKAY = 2'b01;
  localparam logic [1:0] AXI_RESP_SLVERR = 2'b10;
  localparam logic [1:0] AXI_RESP_DECERR = 2'b11;
  localparam logic [AXI_ID_W-1:0] AXI_READ_ID = '0;
  localparam logic [AXI_ID_W-1:0] AXI_WRITE_ID = '0;
  typedef logic [AXI_ADDR_W-1:0] addr_t;

  // BURST SPLIT
  localparam int unsigned PAGE_BEATS = AXI_BOUNDARY / BEAT_BYTES;  // 256
  localparam int unsigned PAGE_BEAT_W = $clog2(PAGE_BEATS);
  localparam int unsigned BURST_BEATS_W = $clog2(AXI_MAX_BEATS + 1);
  localparam int unsigned BEATS_LEFT_W = 16;
  typedef logic [PAGE_BEAT_W-1:0] page_beat_t;  // beat within a 4 KB page, address bits 11:4
  typedef logic [BURST_BEATS_W-1:0] burst_beats_t;

  // Beats of the next burst: the beats left, at most AXI_MAX_BEATS, cut at the 4 KB boundary.
  function automatic burst_beats_t burst_beats(input page_beat_t page_beat,
                                               input logic [BEATS_LEFT_W-1:0] beats_left);
    logic [PAGE_BEAT_W:0] to_boundary;
    burst_beats_t len_max;
    to_boundary = (PAGE_BEAT_W + 1)'(PAGE_BEATS) - {1'b0, page_beat};
    len_max = (beats_left < BEATS_LEFT_W'(AXI_MAX_BEATS)) ? BURST_BEATS_W'(beats_left) :
        BURST_BEATS_W'(AXI_MAX_BEATS);
    return (to_boundary < (PAGE_BEAT_W + 1)'(len_max)) ? BURST_BEATS_W'(to_boundary) : len_max;
  endfunction

  // APB REGISTER MAP
  localparam int unsigned APB_ADDR_W = 12;
  localparam logic [APB_ADDR_W-1:0] REG_ID = 12'h000;
  localparam logic [APB_ADDR_W-1:0] REG_BUILD = 12'h004;
  localparam logic [APB_ADDR_W-1:0] REG_CTRL = 12'h008;
  localparam logic [APB_ADDR_W-1:0] REG_STATUS = 12'h00C;
  localparam logic [APB_ADDR_W-1:0] REG_INT_ENABLE = 12'h010;
  localparam logic [APB_ADDR_W-1:0] REG_INT_STATUS = 12'h014;
  localparam logic [APB_ADDR_W-1:0] REG_ERR_INFO = 12'h018;
  localparam logic [APB_ADDR_W-1:0] REG_RING_RD = 12'h020;
  localparam logic [APB_ADDR_W-1:0] REG_RING_WR = 12'h024;
  localparam logic [APB_ADDR_W-1:0] REG_RING_WATERMARK = 12'h028;

  localparam logic [APB_ADDR_W-1:0] REG_IN_ADDR_LO = 12'h040;
  localparam logic [APB_ADDR_W-1:0] REG_IN_ADDR_HI = 12'h044;
  localparam logic [APB_ADDR_W-1:0] REG_IN_PITCH = 12'h048;
  localparam logic [APB_ADDR_W-1:0] REG_FRAME_SIZE = 12'h04C;
  localparam logic [APB_ADDR_W-1:0] REG_FORMAT = 12'h050;
  localparam logic [APB_ADDR_W-1:0] REG_OCTAVES = 12'h054;
  localparam logic [APB_ADDR_W-1:0] REG_STRIPE_W = 12'h058;
  localparam logic [APB_ADDR_W-1:0] REG_CONTRAST = 12'h05C;
  localparam logic [APB_ADDR_W-1:0] REG_EDGE_RATIO = 12'h060;
  localparam logic [APB_ADDR_W-1:0] REG_BUDGET = 12'h064;
  localparam logic [APB_ADDR_W-1:0] REG_RING_BASE_LO = 12'h068;
  localparam logic [APB_ADDR_W-1:0] REG_RING_BASE_HI = 12'h06C;
  localparam logic [APB_ADDR_W-1:0] REG_RING_SIZE = 12'h070;
  localparam logic [APB_ADDR_W-1:0] REG_STAGE_BASE_LO = 12'h074;
  localparam logic [APB_ADDR_W-1:0] REG_STAGE_BASE_HI = 12'h078;
  localparam logic [APB_ADDR_W-1:0] REG_STAGE_SIZE = 12'h07C;
  localparam logic [APB_ADDR_W-1:0] REG_BASE1_ADDR_LO = 12'h080;  // octave o at + 16 (o - 1)
  localparam logic [APB_ADDR_W-1:0] REG_BASE1_ADDR_HI = 12'h084;
  localparam logic [APB_ADDR_W-1:0] REG_BASE1_PITCH = 12'h088;

  localparam logic [APB_ADDR_W-1:0] REG_CNT_CANDIDATES = 12'h100;
  localparam logic [APB_ADDR_W-1:0] REG_CNT_ACCEPTED = 12'h104;
  localparam logic [APB_ADDR_W-1:0] REG_CNT_REJ_CONTRAST = 12'h108;
  localparam logic [APB_ADDR_W-1:0] REG_CNT_REJ_EDGE = 12'h10C;
  localparam logic [APB_ADDR_W-1:0] REG_CNT_REJ_SINGULAR = 12'h110;
  localparam logic [APB_ADDR_W-1:0] REG_CNT_REJ_UNSTABLE = 12'h114;
  localparam logic [APB_ADDR_W-1:0] REG_CNT_DROP_TILE_CAP = 12'h118;
  localparam logic [APB_ADDR_W-1:0] REG_CNT_DROP_BUDGET = 12'h11C;
  localparam logic [APB_ADDR_W-1:0] REG_CNT_DROP_NO_PEAK = 12'h120;
  localparam logic [APB_ADDR_W-1:0] REG_CNT_DROP_RING_FULL = 12'h124;
  localparam logic [APB_ADDR_W-1:0] REG_CNT_DROP_ERROR = 12'h128;
  localparam logic [APB_ADDR_W-1:0] REG_CNT_ORIENTED = 12'h12C;
  localparam logic [APB_ADDR_W-1:0] REG_CNT_RECORD_JOBS = 12'h130;
  localparam logic [APB_ADDR_W-1:0] REG_CNT_RECORDS = 12'h134;
  localparam logic [APB_ADDR_W-1:0] REG_CNT_CYCLES = 12'h138;
  localparam logic [APB_ADDR_W-1:0] REG_CNT_FRONT_PAIRS = 12'h13C;
  localparam logic [APB_ADDR_W-1:0] REG_CNT_FRONT_CYCLES = 12'h140;
  localparam logic [APB_ADDR_W-1:0] REG_CNT_KP_CYCLES = 12'h144;
  localparam logic [APB_ADDR_W-1:0] REG_CNT_DROP_STAGE = 12'h148;
  localparam logic [APB_ADDR_W-1:0] REG_CNT_DROP_KP_STOP = 12'h14C;
  localparam logic [APB_ADDR_W-1:0] REG_CNT_MERGE_CYCLES = 12'h150;
  localparam int unsigned NUM_COUNTERS = 21;
  localparam logic [APB_ADDR_W-1:0] REG_LAST_CNT_OFFSET = 12'h080;  // LAST_CNT_<name> at CNT_<name> + 0x80

  localparam logic [APB_ADDR_W-1:0] REG_COEF = 12'h400;  // + 0x200 bank + 0x40 scale + 4 tap

  localparam logic [31:0] ID_VALUE = 32'h534B_5231;
  localparam logic [7:0] VERSION = 8'h12;  // major 1 in bits 7:4, minor 2 in bits 3:0

  // CTRL, STATUS, INTERRUPT AND ERROR FIELDS
  localparam int unsigned CTRL_START = 0;
  localparam int unsigned CTRL_ABORT = 1;

  localparam int unsigned STATUS_BUSY = 0;
  localparam int unsigned STATUS_HELD = 1;
  localparam int unsigned STATUS_DRAIN_WAIT = 2;
  localparam int unsigned STATUS_MERGE = 3;
  localparam int unsigned STATUS_OCTAVE_LSB = 4;  // 2 bits
  localparam int unsigned STATUS_CFG_CODE_LSB = 16;  // 8 bits

  localparam int unsigned INT_DONE = 0;
  localparam int unsigned INT_ERROR = 1;
  localparam int unsigned INT_WATERMARK = 2;
  localparam int unsigned NUM_INT = 3;

  localparam int unsigned ERR_CFG = 0;
  localparam int unsigned ERR_AXI_READ = 1;
  localparam int unsigned ERR_AXI_WRITE = 2;
  localparam int unsigned ERR_START_OVERRUN = 3;
  localparam int unsigned ERR_RD_INDEX = 4;
  localparam int unsigned ERR_ABORTED = 5;
  localparam int unsigned ERR_HELD_CANCELLED = 6;
  localparam int unsigned ERR_STAGE_FULL = 7;
  localparam int unsigned NUM_ERR = 8;

  // CONFIGURATION CHECK CODES
  typedef enum logic [7:0] {
    CFG_OK           = 8'd0,
    CFG_FRAME_W      = 8'd1,
    CFG_FRAME_H      = 8'd2,
    CFG_FORMAT       = 8'd3,
    CFG_OCTAVES      = 8'd4,
    CFG_STRIPE_W     = 8'd5,
    CFG_IN_ALIGN     = 8'd6,
    CFG_BASE_ALIGN   = 8'd7,
    CFG_RING_ALIGN   = 8'd8,
    CFG_RING_SIZE    = 8'd9,
    CFG_RING_INDEX   = 8'd10,
    CFG_KERNEL0      = 8'd11,
    CFG_KERNEL1      = 8'd12,
    CFG_STAGE        = 8'd13,
    CFG_STAGE_RING   = 8'd14,
    CFG_STAGE_BASE   = 8'd15,
    CFG_STAGE_INPUT  = 8'd16
  } cfg_code_e;

  // STAGING AND MERGE
  localparam int unsigned STAGE_MAX_RECORDS = 16384;
  localparam int unsigned STAGE_INDEX_W = 14;
  localparam int unsigned MAX_SEGMENTS = 64;  // stripes of a pass, at most 60
  localparam int unsigned SEGMENT_W = 6;
  localparam int unsigned CFG_SETTLE_CLOCKS = 4;  // staged write to a start that may begin

  // FRAME PARAMETERS CAPTURED AT START
  typedef struct packed {
    addr_t        in_addr;
    logic [23:0]  in_pitch;
    dim_t         frame_w;
    dim_t         frame_h;
    logic         fmt10;
    logic [2:0]   octaves;
    logic [9:0]   stripe_w;
    logic [15:0]  contrast;
    logic [7:0]   edge_ratio;
    logic [3:0]   budget;
    addr_t        ring_base;
    logic [15:0]  ring_size;
    addr_t        stage_base;
    logic [15:0]  stage_size;
    addr_t [MAX_OCTAVES-1:1] base_addr;
    logic [MAX_OCTAVES-1:1][23:0] base_pitch;
  } frame_cfg_t;

  // STRIPE COMMAND, SEQUENCER TO FETCHER
  typedef struct packed {
    addr_t       src_addr;  // row 0, column 0 of the octave image
    logic [23:0] src_pitch;
    fmt_e        fmt;
    dim_t        frame_w;  // octave size
    dim_t        frame_h;
    dim_t        x0;
    dim_t        width;  // interior width
    logic        last;  // last stripe of the pass
  } stripe_cmd_t;

  // KEYPOINT, REFINER TO ORIENTATION
  localparam int unsigned OFFSET_W = 23;  // Q.20
  typedef logic signed [OFFSET_W-1:0] offset_t;
  typedef struct packed {
    logic [1:0]  octave;
    logic [1:0]  level;  // final level k_f
    dim_t        x_det;  // detected position, for the tile
    dim_t        y_det;
    dim_t        x_fin;  // final integer position
    dim_t        y_fin;
    offset_t     offset_x;
    offset_t     offset_y;
    offset_t     offset_s;
    logic [23:0] x;  // record fields
    logic [23:0] y;
    logic [15:0] scale;
    logic [23:0] response;
    logic        minimum;
    logic        relocated;
  } keypoint_t;

  // ORIENTATION JOB, ORIENTATION TO DESCRIPTOR
  typedef struct packed {
    keypoint_t  kp;
    logic [15:0] angle;
    logic [7:0]  peak;
  } ori_job_t;

  // WINDOW READ, FOUR LATTICE POINTS A CLOCK
  localparam int unsigned LATTICE_W = 30;  // signed Q13.16 octave pixels
  localparam int unsigned SAMPLE_W = 18;  // Q16.2
  localparam int unsigned WIN_POINTS = 4;
  typedef logic signed [LATTICE_W-1:0] lattice_t;
  typedef logic [SAMPLE_W-1:0] sample_t;
  localparam int unsigned STORED_ROW_W = 16;  // stored-row counter of the window memory
  typedef logic [STORED_ROW_W-1:0] stored_row_t;  // runs on modulo 2^16
  typedef struct packed {
    stored_row_t first_row;  // stripe's first stored row, B
    logic [1:0] level;  // 1 to 3
    lattice_t [WIN_POINTS-1:0] px;
    lattice_t [WIN_POINTS-1:0] py;
  } win_req_t;
  typedef sample_t [WIN_POINTS-1:0] win_rsp_t;

  // RECORD JOB, PRODUCER TO RING WRITER
  typedef struct packed {
    desc_t    desc;
    rec_hdr_t hdr;
  } record_t;

endpackage
