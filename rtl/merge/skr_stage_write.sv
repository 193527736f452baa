// Staging writer: stage index, key and segment of each record, and its bursts to staging.
module skr_stage_write
  import skr_pkg::*;
  import skr_merge_pkg::*;
#(
    parameter bit          DESC_EN     = 1'b1,
    parameter int unsigned ROW_COUNT_W = 16
) (
    input  logic                           i_clk,
    input  logic                           i_rst_n,
    input  addr_t                          i_stage_base,
    input  stage_cap_t                     i_capacity,
    input  logic                           i_pass_start,
    input  logic                           i_stop,
    // records from the keypoint path
    input  logic                           i_rec_valid,
    output logic                           o_rec_ready,
    // The build without the descriptor stages the header alone.
    /* verilator lint_off UNUSEDSIGNAL */
    input  record_t                        i_rec,
    /* verilator lint_on UNUSEDSIGNAL */
    input  dim_t                           i_rec_row,
    input  logic         [ROW_COUNT_W-1:0] i_rec_first_row,
    // key store and segment table
    output logic                           o_stage,
    output key_pos_t                       o_stage_pos,
    output dim_t                           o_stage_row,
    output logic                           o_segment_open,
    // pass totals and counter events
    output stage_count_t                   o_count,
    output logic                           o_overflow,
    output logic                           o_job,
    output logic                           o_stage_full,
    output logic         [           31:0] o_drop_stage,
    output logic                           o_idle,
    output logic                           o_wr_error,
    // bursts to the write arbiter
    output logic                           o_aw_valid,
    input  logic                           i_aw_ready,
    output addr_t                          o_aw_addr,
    output logic         [  AXI_LEN_W-1:0] o_aw_len,
    output logic                           o_w_valid,
    input  logic                           i_w_ready,
    output logic         [ AXI_DATA_W-1:0] o_w_data,
    output logic         [ AXI_STRB_W-1:0] o_w_strb,
    output logic                           o_w_last,
    input  logic                           i_b_valid,
    input  logic                           i_b_error
);

  localparam int unsigned STAGE_BEATS = record_beats(DESC_EN);
  localparam int unsigned STAGE_REC_BYTES = STAGE_BEATS * BEAT_BYTES;
  localparam int unsigned BEAT_CNT_W = $clog2(STAGE_BEATS + 1);
  localparam int unsigned RESP_CNT_W = $clog2(STAGE_BURSTS + 1);

  typedef logic [BEAT_CNT_W-1:0] beat_cnt_t;

  // RECORD INTAKE
  logic                          accept;
  logic                          room;
  logic                          stage;
  logic                          overflow_now;
  logic                          holding_r;  // a record is being written
  logic                          resp_room;
  logic         [RESP_CNT_W-1:0] resp_count_r;
  stage_count_t                  count_r;
  logic                          overflow_r;

  // Two response slots are kept free because a record may take two bursts.
  assign resp_room = (resp_count_r <= RESP_CNT_W'(STAGE_BURSTS - 2));
  assign o_rec_ready = !holding_r && resp_room;
  assign accept = i_rec_valid && o_rec_ready;
  assign room = (count_r < STAGE_COUNT_W'(i_capacity));

  // Records that arrive during a stop are taken and counted, but never staged, and
  // they never make the pass overflow.
  assign stage = accept && !i_stop && !overflow_r && room;
  assign overflow_now = accept && !i_stop && !overflow_r && !room;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_pass_start) begin
      count_r    <= '0;
      overflow_r <= 1'b0;
    end else begin
      if (overflow_now) overflow_r <= 1'b1;
      if (accept && !overflow_r && !overflow_now) count_r <= count_r + 1'b1;
    end
  end

  assign o_count    = count_r;
  assign o_overflow = overflow_r;

  // COUNTER EVENTS
  // The record that overflows the pass brings every record staged before it.
  logic        job_r;
  logic        stage_full_r;
  logic [31:0] drop_stage_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      job_r        <= 1'b0;
      stage_full_r <= 1'b0;
      drop_stage_r <= '0;
    end else begin
      job_r        <= accept;
      stage_full_r <= overflow_now;
      if (overflow_now) drop_stage_r <= 32'(count_r) + 32'd1;
      else drop_stage_r <= 32'(accept && overflow_r);
    end
  end

  assign o_job        = job_r;
  assign o_stage_full = stage_full_r;
  assign o_drop_stage = drop_stage_r;

  // KEY POSITION
  key_pos_t pos_r;  // word and lane of the next staged record

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_pass_start) pos_r <= '0;
    else if (stage) pos_r <= key_next(pos_r);
  end

  // SEGMENTS
  // A record opens a segment when its stripe's first stored row changes, and also
  // when its row falls below the last one, in case the row count wrapped round to
  // the previous stripe's value.
  logic                   first_r;  // no record staged yet in this pass
  logic [ROW_COUNT_W-1:0] last_first_row_r;
  dim_t                   last_row_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_pass_start) first_r <= 1'b1;
    else if (stage) first_r <= 1'b0;
  end

  always_ff @(posedge i_clk) begin
    if (stage) begin
      last_first_row_r <= i_rec_first_row;
      last_row_r       <= i_rec_row;
    end
  end

  assign o_stage = stage;
  assign o_stage_pos = pos_r;
  assign o_stage_row = i_rec_row;
  assign o_segment_open = first_r || (i_rec_first_row != last_first_row_r) ||
      (i_rec_row < last_row_r);

  // RECORD DATA
  logic      [STAGE_BEATS*AXI_DATA_W-1:0] data_r;
  beat_cnt_t                              w_left_r;
  beat_cnt_t                              w_index_r;
  logic                                   w_beat;

  assign w_beat = o_w_valid && i_w_ready;

  if (STAGE_BEATS > 1) begin : g_shift
    always_ff @(posedge i_clk) begin
      if (stage) data_r <= i_rec[STAGE_BEATS*AXI_DATA_W-1:0];
      else if (w_beat) data_r <= {AXI_DATA_W'(0), data_r[STAGE_BEATS*AXI_DATA_W-1:AXI_DATA_W]};
    end
  end else begin : g_hold
    always_ff @(posedge i_clk) begin
      if (stage) data_r <= i_rec[AXI_DATA_W-1:0];
    end
  end

  // ADDRESS AND SPLIT
  record_offset_t                     next_offset_r;  // offset of the record at count_r
  record_offset_t                     rec_offset_r;
  logic                               addr_pending_r;
  logic                               split_pending_r;
  logic           [RECORD_OFFSET_W:0] rec_low_r;
  logic           [  AXI_ADDR_W-1:12] rec_page_r;
  addr_t                              rec_addr;
  beat_cnt_t                          first_beats;
  beat_cnt_t                          first_beats_r;
  logic                               two_bursts_r;
  logic                               aw_valid_r;
  logic                               aw_second_r;
  addr_t                              aw_addr_r;
  logic           [    AXI_LEN_W-1:0] aw_len_r;
  logic                               aw_taken;
  logic                               start_bursts;
  logic                               abandon;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_pass_start) next_offset_r <= '0;
    else if (stage) next_offset_r <= next_offset_r + record_offset_t'(STAGE_REC_BYTES);
  end

  // The address is summed over two clocks, split at the offset width.
  assign rec_addr = {
    i_stage_base[AXI_ADDR_W-1:RECORD_OFFSET_W] + (AXI_ADDR_W - RECORD_OFFSET_W)'(rec_low_r[RECORD_OFFSET_W]),
    rec_low_r[RECORD_OFFSET_W-1:0]
  };
  assign first_beats = BEAT_CNT_W'(burst_beats(rec_low_r[11:4], BEATS_LEFT_W'(STAGE_BEATS)));
  assign aw_taken = aw_valid_r && i_aw_ready;

  // A record whose first burst is not yet out when the stop arrives is never sent.
  assign start_bursts = split_pending_r && !i_stop;
  assign abandon = split_pending_r && i_stop;

  always_ff @(posedge i_clk) begin
    if (stage) rec_offset_r <= next_offset_r;
    if (addr_pending_r)
      rec_low_r <= {1'b0, i_stage_base[RECORD_OFFSET_W-1:0]} + {1'b0, rec_offset_r};
    if (split_pending_r) begin
      rec_page_r    <= rec_addr[AXI_ADDR_W-1:12];
      first_beats_r <= first_beats;
      two_bursts_r  <= (first_beats != BEAT_CNT_W'(STAGE_BEATS));
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      holding_r       <= 1'b0;
      addr_pending_r  <= 1'b0;
      split_pending_r <= 1'b0;
      aw_valid_r      <= 1'b0;
      aw_second_r     <= 1'b0;
      w_left_r        <= '0;
    end else begin
      addr_pending_r  <= stage;
      split_pending_r <= addr_pending_r;
      if (stage) holding_r <= 1'b1;
      else if (abandon) holding_r <= 1'b0;
      else if (holding_r && !addr_pending_r && !split_pending_r && !aw_valid_r && (w_left_r == '0))
        holding_r <= 1'b0;

      if (start_bursts) begin
        aw_valid_r  <= 1'b1;
        aw_second_r <= 1'b0;
        w_left_r    <= BEAT_CNT_W'(STAGE_BEATS);
      end else begin
        if (aw_taken) begin
          aw_valid_r  <= two_bursts_r && !aw_second_r;
          aw_second_r <= 1'b1;
        end
        if (w_beat) w_left_r <= w_left_r - 1'b1;
      end
    end
  end

  // The first burst's address and length are loaded whether or not the stop has come,
  // which keeps the stop off their enables. An abandoned record never raises AW.
  always_ff @(posedge i_clk) begin
    if (split_pending_r) begin
      aw_addr_r <= rec_addr;
      aw_len_r  <= AXI_LEN_W'(first_beats - 1'b1);
    end else if (aw_taken && !aw_second_r) begin
      aw_addr_r <= {rec_page_r + 1'b1, 12'h000};
      aw_len_r  <= AXI_LEN_W'(STAGE_BEATS) - AXI_LEN_W'(first_beats_r) - 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (split_pending_r) w_index_r <= '0;
    else if (w_beat) w_index_r <= w_index_r + 1'b1;
  end

  assign o_aw_valid = aw_valid_r;
  assign o_aw_addr = aw_addr_r;
  assign o_aw_len = aw_len_r;
  assign o_w_valid = (w_left_r != '0);
  assign o_w_data = data_r[AXI_DATA_W-1:0];
  assign o_w_strb = '1;
  assign o_w_last = (w_left_r == beat_cnt_t'(1)) ||
      (two_bursts_r && (w_index_r == first_beats_r - 1'b1));

  // RESPONSES
  logic wr_error_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      resp_count_r <= '0;
      wr_error_r   <= 1'b0;
    end else begin
      resp_count_r <= resp_count_r + RESP_CNT_W'(aw_taken) - RESP_CNT_W'(i_b_valid);
      wr_error_r   <= i_b_valid && i_b_error;
    end
  end

  assign o_wr_error = wr_error_r;
  assign o_idle = !holding_r && (resp_count_r == '0);

  // ASSERTIONS
`ifndef SYNTHESIS
  a_resp_owed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_b_valid |-> resp_count_r != '0)
  else $error("skr_stage_write: response with no burst");

  a_resp_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      aw_taken |-> resp_count_r < RESP_CNT_W'(STAGE_BURSTS))
  else $error("skr_stage_write: too many bursts waiting for a response");

  a_count_wrap :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) accept && !overflow_r |-> count_r != '1)
  else $error("skr_stage_write: record count of the pass wrapped");

  stage_index_t pos_index;

  assign pos_index = key_index(pos_r);

  a_key_pos :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      stage |-> pos_index == count_r[STAGE_INDEX_W-1:0])
  else $error("skr_stage_write: key position apart from the record index");

  a_capacity :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      stage |-> 32'(i_capacity) <= STAGE_MAX_RECORDS && i_capacity != '0)
  else $error("skr_stage_write: staging capacity outside 1 to 16384");

  a_burst_in_page :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_aw_valid |-> (9'(o_aw_addr[11:4]) + 9'(o_aw_len) < 9'(PAGE_BEATS)))
  else $error("skr_stage_write: burst crosses 4 KB");

  logic w_wait;
  logic aw_wait;
  logic [AXI_DATA_W+1:0] w_word;
  logic [AXI_ADDR_W+AXI_LEN_W:0] aw_word;

  assign w_wait  = o_w_valid && !i_w_ready;
  assign aw_wait = o_aw_valid && !i_aw_ready;
  assign w_word  = {o_w_valid, o_w_last, o_w_data};
  assign aw_word = {o_aw_valid, o_aw_addr, o_aw_len};

  a_w_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rst_n && w_wait |=> $stable(w_word))
  else $error("skr_stage_write: W changed before it was taken");

  a_aw_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rst_n && aw_wait |=> $stable(aw_word))
  else $error("skr_stage_write: AW changed before it was taken");
`endif

endmodule
