// Types and sizes of the record merge.
package skr_merge_pkg;

  import skr_pkg::*;

  // STAGING
  localparam int unsigned STAGE_COUNT_W = 16;  // records of a pass, with those after a stop
  localparam int unsigned STAGE_CAP_W = STAGE_INDEX_W + 1;  // capacity, up to 16384
  localparam int unsigned RECORD_OFFSET_W = 24;  // byte offset of a record from its base
  localparam int unsigned STAGE_BURSTS = 16;  // staging bursts waiting for a response

  typedef logic [STAGE_INDEX_W-1:0] stage_index_t;
  typedef logic [STAGE_COUNT_W-1:0] stage_count_t;
  typedef logic [STAGE_CAP_W-1:0] stage_cap_t;
  typedef logic [RECORD_OFFSET_W-1:0] record_offset_t;

  // SEGMENTS AND KEYS
  typedef logic [SEGMENT_W-1:0] segment_t;
  typedef struct packed {
    logic empty;  // sorts after every valid key
    dim_t row;
  } merge_key_t;

  // COPY BUFFER
  localparam int unsigned COPY_SLOTS = 8;
  localparam int unsigned READ_QUEUE_DEPTH = 8;

  // Beats of a record, 16 bytes each, in a build.
  function automatic int unsigned record_beats(input bit desc_en);
    return desc_en ? REC_BEATS : HDR_BYTES / BEAT_BYTES;
  endfunction

endpackage
