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

  // KEY STORE
  // Three rows share each word of the one-port store. Staging fills the words in
  // index order, so record i sits in word i / 3 at lane i mod 3, and both are kept
  // as counters instead of being divided out.
  localparam int unsigned KEY_LANES = 3;
  localparam int unsigned KEY_WORDS = (STAGE_MAX_RECORDS + KEY_LANES - 1) / KEY_LANES;  // 5462
  localparam int unsigned KEY_WORD_W = $clog2(KEY_WORDS);
  localparam int unsigned KEY_LANE_W = $clog2(KEY_LANES);
  localparam int unsigned KEY_DATA_W = KEY_LANES * DIM_W;

  typedef logic [KEY_WORD_W-1:0] key_word_t;
  typedef logic [KEY_LANE_W-1:0] key_lane_t;
  typedef logic [KEY_LANES-1:0][DIM_W-1:0] key_data_t;
  typedef struct packed {
    key_word_t word;
    key_lane_t lane;
  } key_pos_t;

  function automatic key_pos_t key_next(input key_pos_t pos);
    key_pos_t next;
    if (pos.lane == key_lane_t'(KEY_LANES - 1)) begin
      next.word = pos.word + 1'b1;
      next.lane = '0;
    end else begin
      next.word = pos.word;
      next.lane = pos.lane + 1'b1;
    end
    return next;
  endfunction

  function automatic stage_index_t key_index(input key_pos_t pos);
    return stage_index_t'(KEY_LANES) * stage_index_t'(pos.word) + stage_index_t'(pos.lane);
  endfunction

  // COPY BUFFER
  localparam int unsigned COPY_SLOTS = 8;
  localparam int unsigned READ_QUEUE_DEPTH = 8;

  // Beats of a record, 16 bytes each, in a build.
  function automatic int unsigned record_beats(input bit desc_en);
    return desc_en ? REC_BEATS : HDR_BYTES / BEAT_BYTES;
  endfunction

endpackage
