// Shared types, limits and register map of the descriptor matcher.
package skr_match_pkg;

  // BUS
  localparam int unsigned AXI_ADDR_W = skr_pkg::AXI_ADDR_W;
  localparam int unsigned AXI_DATA_W = skr_pkg::AXI_DATA_W;
  localparam int unsigned AXI_STRB_W = skr_pkg::AXI_STRB_W;
  localparam int unsigned AXI_ID_W = skr_pkg::AXI_ID_W;
  localparam int unsigned AXI_MAX_BEATS = skr_pkg::AXI_MAX_BEATS;
  localparam int unsigned AXI_MAX_READS = skr_pkg::AXI_MAX_READS;
  localparam int unsigned APB_ADDR_W = skr_pkg::APB_ADDR_W;
  localparam int unsigned BEAT_BYTES = skr_pkg::BEAT_BYTES;
  typedef logic [AXI_ADDR_W-1:0] addr_t;
  typedef logic [AXI_DATA_W-1:0] beat_t;

  // BUILD LIMITS
  // NUM_PE is a power of two from 2 to MAX_PE, NUM_SLOTS from 1 to MAX_SLOTS. Fields that
  // cross unit boundaries are sized for the limits.
  localparam int unsigned MAX_PE = 64;
  localparam int unsigned MAX_SLOTS = 8;
  localparam int unsigned MAX_PASS_QUERIES = MAX_PE * MAX_SLOTS;  // 512
  localparam int unsigned PE_W = $clog2(MAX_PE);  // 6
  localparam int unsigned PAIR_W = PE_W - 1;  // 5
  localparam int unsigned SLOT_W = $clog2(MAX_SLOTS);  // 3
  localparam int unsigned ROWS_W = SLOT_W + 1;  // 4, U from 1 to 8
  localparam int unsigned PASS_QUERIES_W = $clog2(MAX_PASS_QUERIES + 1);  // 10

  // DESCRIPTORS
  localparam int unsigned DESC_BYTES = 128;
  localparam int unsigned DESC_BEATS = DESC_BYTES / BEAT_BYTES;  // 8
  localparam int unsigned BEAT_INDEX_W = $clog2(DESC_BEATS);  // 3
  localparam int unsigned LANES = BEAT_BYTES;  // bytes compared per PE and clock
  localparam int unsigned STORE_WORDS_MAX = MAX_SLOTS * DESC_BEATS;  // 64
  localparam int unsigned STORE_ADDR_W = $clog2(STORE_WORDS_MAX);  // 6, slot * 8 + beat
  localparam int unsigned STORE_WORD_W = 2 * AXI_DATA_W;  // one beat of an even and an odd PE

  // JOB LIMITS
  localparam int unsigned QUERY_COUNT_W = 16;  // Q from 1 to 65,535
  localparam int unsigned MAP_COUNT_W = 17;  // N from 2 to 131,071
  localparam int unsigned STRIDE_W = 16;
  localparam int unsigned RATIO_W = 16;  // R, the squared ratio in Q0.16
  localparam int unsigned MIN_MAP_COUNT = 2;
  localparam int unsigned MIN_STRIDE = DESC_BYTES;
  localparam int unsigned PASS_INDEX_W = 15;  // passes of a job, at most 32,768 in a 2 x 1 build
  typedef logic [QUERY_COUNT_W-1:0] query_index_t;
  typedef logic [MAP_COUNT_W-1:0] entry_index_t;
  typedef logic [PASS_INDEX_W-1:0] pass_index_t;

  // DISTANCES
  // An exact squared distance is at most 128 x 255^2 = 8,323,200, so 23 bits.
  // DIST_EMPTY stands for the empty second neighbour of a fresh slot.
  localparam int unsigned DIST_W = 23;
  localparam int unsigned BEAT_DIST_W = 20;  // sum of 16 squares
  localparam int unsigned RATIO_PRODUCT_W = DIST_W + RATIO_W;  // 39
  typedef logic [DIST_W-1:0] dist_t;
  localparam dist_t DIST_EMPTY = '1;

  // JOB SETTINGS
  // The working copy captured at an accepted start. Units read it as static
  // settings while the job runs.
  typedef struct packed {
    addr_t                    query_base;
    logic [STRIDE_W-1:0]      query_stride;
    query_index_t             query_count;
    addr_t                    map_base;
    entry_index_t             map_count;
    addr_t                    result_base;
    logic [RATIO_W-1:0]       ratio;
  } job_t;

  // PASS
  typedef struct packed {
    pass_index_t                index;
    query_index_t               first_query;  // job index of the pass's query 0
    logic [PASS_QUERIES_W-1:0]  queries;      // Q_p, 1 to NUM_PE x NUM_SLOTS
    logic [ROWS_W-1:0]          rows;         // U = ceil(Q_p / NUM_PE)
    logic                       last;         // last pass of the job
  } pass_t;

  // STORE WRITE
  // Word slot * 8 + beat of pair macro pair holds that beat of the queries of
  // PEs 2 pair (bits 127:0) and 2 pair + 1 (bits 255:128).
  typedef struct packed {
    logic                     valid;
    logic [PAIR_W-1:0]        pair;
    logic [STORE_ADDR_W-1:0]  addr;
    logic [STORE_WORD_W-1:0]  data;
  } store_wr_t;

  // BROADCAST
  // One map beat for one slot row, in the order entry, slot, beat. A clock
  // without valid is a bubble and carries nothing.
  typedef struct packed {
    logic                       valid;
    beat_t                      data;
    entry_index_t               entry;
    logic [SLOT_W-1:0]          slot;
    logic [BEAT_INDEX_W-1:0]    beat;
    logic                       first;    // entry 0, so the slot starts afresh
    logic                       last;     // entry N - 1, slot U - 1, beat 7
    logic [ROWS_W-1:0]          rows;     // U of the running pass
    logic [PASS_QUERIES_W-1:0]  queries;  // Q_p of the running pass
  } bcast_t;

  // NEAREST NEIGHBOURS
  typedef struct packed {
    entry_index_t  best_index;
    dist_t         best_dist;
    entry_index_t  second_index;
    dist_t         second_dist;
  } nn_t;

  // One drained result on its way out, in query order.
  typedef struct packed {
    nn_t   nn;
    logic  last;  // last result of its pass
  } drain_t;

  // RESULT RECORD
  // One 16-byte beat per query, byte 0 in the low bits.
  localparam int unsigned RESULT_BYTES = 16;
  localparam int unsigned FLAG_PASS = 0;
  typedef struct packed {
    logic [7:0]   reserved;      // byte 15, zero
    logic [7:0]   flags;         // byte 14, bit 0 PASS
    logic [23:0]  second_dist;   // bytes 11..13, bits 22:0
    logic [23:0]  best_dist;     // bytes 8..10, bits 22:0
    logic [23:0]  second_index;  // bytes 5..7, bits 16:0
    logic [23:0]  best_index;    // bytes 2..4, bits 16:0
    logic [15:0]  query;         // bytes 0..1
  } result_t;

  // APB REGISTER MAP
  localparam logic [APB_ADDR_W-1:0] REG_ID = 12'h000;
  localparam logic [APB_ADDR_W-1:0] REG_BUILD = 12'h004;
  localparam logic [APB_ADDR_W-1:0] REG_CTRL = 12'h008;
  localparam logic [APB_ADDR_W-1:0] REG_STATUS = 12'h00C;
  localparam logic [APB_ADDR_W-1:0] REG_INT_ENABLE = 12'h010;
  localparam logic [APB_ADDR_W-1:0] REG_INT_STATUS = 12'h014;
  localparam logic [APB_ADDR_W-1:0] REG_ERR_INFO = 12'h018;

  localparam logic [APB_ADDR_W-1:0] REG_Q_BASE_LO = 12'h040;
  localparam logic [APB_ADDR_W-1:0] REG_Q_BASE_HI = 12'h044;
  localparam logic [APB_ADDR_W-1:0] REG_Q_STRIDE = 12'h048;
  localparam logic [APB_ADDR_W-1:0] REG_Q_COUNT = 12'h04C;
  localparam logic [APB_ADDR_W-1:0] REG_M_BASE_LO = 12'h050;
  localparam logic [APB_ADDR_W-1:0] REG_M_BASE_HI = 12'h054;
  localparam logic [APB_ADDR_W-1:0] REG_M_COUNT = 12'h058;
  localparam logic [APB_ADDR_W-1:0] REG_R_BASE_LO = 12'h05C;
  localparam logic [APB_ADDR_W-1:0] REG_R_BASE_HI = 12'h060;
  localparam logic [APB_ADDR_W-1:0] REG_RATIO = 12'h064;

  localparam logic [APB_ADDR_W-1:0] REG_CNT_RESULTS = 12'h100;
  localparam logic [APB_ADDR_W-1:0] REG_CNT_PASSED = 12'h104;
  localparam logic [APB_ADDR_W-1:0] REG_CNT_PASSES = 12'h108;
  localparam logic [APB_ADDR_W-1:0] REG_CNT_BUSY_CLOCKS = 12'h10C;
  localparam logic [APB_ADDR_W-1:0] REG_CNT_RUN_CLOCKS = 12'h110;
  localparam logic [APB_ADDR_W-1:0] REG_CNT_ARRAY_BEATS = 12'h114;
  localparam int unsigned NUM_COUNTERS = 6;

  localparam logic [31:0] ID_VALUE = 32'h534B_4D31;
  localparam logic [7:0] VERSION = 8'h01;  // major 0 in bits 7:4, minor 1 in bits 3:0

  // REGISTER FIELDS
  localparam int unsigned CTRL_START = 0;
  localparam int unsigned CTRL_STOP = 1;

  localparam int unsigned STATUS_BUSY = 0;
  localparam int unsigned STATUS_DONE = 1;
  localparam int unsigned STATUS_OUTCOME_LSB = 2;  // 2 bits
  localparam int unsigned STATUS_CFG_CODE_LSB = 8;  // 4 bits

  localparam int unsigned INT_DONE = 0;
  localparam int unsigned INT_ERROR = 1;
  localparam int unsigned NUM_INT = 2;

  localparam int unsigned ERR_CFG = 0;
  localparam int unsigned ERR_AXI_READ = 1;
  localparam int unsigned ERR_AXI_WRITE = 2;
  localparam int unsigned ERR_START_BUSY = 3;
  localparam int unsigned NUM_ERR = 4;

  localparam int unsigned BUILD_VERSION_LSB = 8;  // 8 bits
  localparam int unsigned BUILD_PE_LSB = 16;  // 8 bits
  localparam int unsigned BUILD_SLOTS_LSB = 24;  // 8 bits

  // JOB OUTCOME
  typedef enum logic [1:0] {
    OUTCOME_COMPLETE   = 2'd0,
    OUTCOME_STOPPED    = 2'd1,
    OUTCOME_READ_ERROR = 2'd2,
    OUTCOME_WRITE_ERROR = 2'd3
  } outcome_e;

  // START CHECKS
  // A refused start reports the lowest code that fails.
  typedef enum logic [3:0] {
    CFG_OK              = 4'd0,
    CFG_QUERY_COUNT     = 4'd1,
    CFG_MAP_COUNT       = 4'd2,
    CFG_QUERY_ALIGN     = 4'd3,
    CFG_STRIDE          = 4'd4,
    CFG_MAP_ALIGN       = 4'd5,
    CFG_RESULT_ALIGN    = 4'd6,
    CFG_QUERY_RANGE     = 4'd7,
    CFG_MAP_RANGE       = 4'd8,
    CFG_RESULT_RANGE    = 4'd9,
    CFG_RESULT_QUERIES  = 4'd10,
    CFG_RESULT_MAP      = 4'd11
  } cfg_code_e;
  localparam int unsigned CHECK_CLOCKS_MAX = 8;  // START access to a refusal

  // MEMORIES
  localparam int unsigned MAP_FIFO_BEATS = 128;
  localparam int unsigned WRITE_BUFFER_BEATS = 32;

endpackage
