// Types and sizes shared by the stripe fetcher and its submodules.
package skr_fetch_pkg;

  import skr_pkg::*;

  // FETCH BUFFER
  localparam int unsigned BUF_BURSTS = AXI_MAX_READS;
  localparam int unsigned BUF_BEATS = BUF_BURSTS * AXI_MAX_BEATS;  // 128
  localparam int unsigned BUF_ADDR_W = $clog2(BUF_BEATS);
  localparam int unsigned SEQ_W = BUF_ADDR_W + 2;  // beat sequence number
  typedef logic [SEQ_W-1:0] beat_seq_t;

  // ROW GEOMETRY
  localparam int unsigned ROW_BEATS_W = 7;  // at most 78 beats in a row
  localparam int unsigned ROW_BYTE_W = ROW_BEATS_W + 4;
  typedef logic [ROW_BEATS_W-1:0] row_beats_t;
  typedef logic [ROW_BYTE_W-1:0] row_byte_t;

  // STRIPE PLAN, ISSUER TO UNPACKER
  typedef struct packed {
    fmt_e       fmt;
    dim_t       x0;
    dim_t       xe;
    col_t       col_first;        // lane 0 of the first pair of a row
    col_t       col_before_last;  // lane 0 of the pair before the last of a row
    col_t       col_edge;         // lane 0 of the last pair inside the frame
    row_t       row_last;
    logic [3:0] byte_first;       // byte of the first fetched pixel in its beat
    row_beats_t row_beats;
  } fetch_plan_t;

  // PAIR SOURCE
  typedef enum logic [1:0] {
    SRC_INSIDE = 2'd0,
    SRC_LEFT   = 2'd1,  // both lanes repeat the first pixel of the row
    SRC_RIGHT  = 2'd2   // both lanes repeat the last pixel of the row
  } pair_src_e;

endpackage
