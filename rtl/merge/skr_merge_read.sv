// Staging reader: record reads into the copy buffer, and its beats out to the ring writer.
module skr_merge_read
  import skr_pkg::*;
  import skr_merge_pkg::*;
#(
    parameter bit DESC_EN = 1'b1
) (
    input  logic                          i_clk,
    input  logic                          i_rst_n,
    input  logic                          i_start,
    input  logic                          i_stop,
    input  addr_t                         i_stage_base,
    // picked records that took a ring slot
    input  logic                          i_push,
    input  stage_index_t                  i_push_index,
    output logic                          o_room,
    // read channels
    output logic                          o_ar_valid,
    input  logic                          i_ar_ready,
    output addr_t                         o_ar_addr,
    output logic         [ AXI_LEN_W-1:0] o_ar_len,
    input  logic                          i_r_valid,
    input  logic         [  AXI_ID_W-1:0] i_r_id,
    input  logic         [AXI_DATA_W-1:0] i_r_data,
    input  logic         [           1:0] i_r_resp,
    input  logic                          i_r_last,
    output logic                          o_rd_error,
    // records to the ring writer
    output logic                          o_copy_valid,
    input  logic                          i_copy_take,
    output logic                          o_beat_valid,
    input  logic                          i_beat_ready,
    output logic         [AXI_DATA_W-1:0] o_beat_data,
    // state
    output logic                          o_idle,
    output logic                          o_empty
);

  localparam int unsigned COPY_BEATS = record_beats(DESC_EN);
  localparam int unsigned STAGE_REC_BYTES = COPY_BEATS * BEAT_BYTES;
  localparam int unsigned BUF_BEATS = COPY_SLOTS * COPY_BEATS;
  localparam int unsigned BUF_ADDR_W = $clog2(BUF_BEATS);
  localparam int unsigned BEAT_CNT_W = $clog2(COPY_BEATS + 1);
  localparam int unsigned READ_CNT_W = $clog2(AXI_MAX_READS + 1);
  localparam int unsigned USED_W = $clog2(COPY_SLOTS + 1);
  localparam int unsigned OUT_DEPTH = 2 * COPY_BEATS + 2;  // one record on W and the next
  localparam int unsigned OUT_CNT_W = $clog2(OUT_DEPTH + 1);

  typedef logic [BUF_ADDR_W-1:0] buf_addr_t;
  typedef logic [BEAT_CNT_W-1:0] beat_cnt_t;


  // READ QUEUE
  logic         queue_pop;
  logic         queue_full;
  logic         queue_empty;
  stage_index_t queue_index;

  // Occupancy counts are not needed here.
  /* verilator lint_off PINCONNECTEMPTY */
  skr_fifo #(
      .DEPTH(READ_QUEUE_DEPTH),
      .WIDTH(STAGE_INDEX_W)
  ) u_queue (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_flush(i_start),
      .i_push (i_push),
      .i_data (i_push_index),
      .o_full (queue_full),
      .i_pop  (queue_pop),
      .o_data (queue_index),
      .o_empty(queue_empty),
      .o_count()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  assign o_room = !queue_full;

  // SLOTS
  logic [USED_W-1:0] used_r;
  logic              alloc;
  logic              free_slot;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_start) begin
      used_r <= '0;
    end else begin
      used_r <= used_r + USED_W'(alloc) - USED_W'(free_slot);
    end
  end

  // ADDRESS
  // A record's address takes three clocks: its offset, the low sum and the split.
  logic                               busy_r;  // a record is between the queue and its last burst
  logic                               offset_pending_r;
  logic                               low_pending_r;
  logic                               split_pending_r;
  record_offset_t                     offset_r;
  logic           [RECORD_OFFSET_W:0] low_r;
  addr_t                              rec_addr;
  beat_cnt_t                          first_beats;

  assign queue_pop = !queue_empty && !busy_r && !i_stop && (used_r < USED_W'(COPY_SLOTS));
  assign rec_addr = {
    i_stage_base[AXI_ADDR_W-1:RECORD_OFFSET_W] + (AXI_ADDR_W - RECORD_OFFSET_W)'(low_r[RECORD_OFFSET_W]),
    low_r[RECORD_OFFSET_W-1:0]
  };
  assign first_beats = BEAT_CNT_W'(burst_beats(low_r[11:4], BEATS_LEFT_W'(COPY_BEATS)));

  always_ff @(posedge i_clk) begin
    if (queue_pop) offset_r <= record_offset_t'(32'(queue_index) * STAGE_REC_BYTES);
    if (low_pending_r) low_r <= {1'b0, i_stage_base[RECORD_OFFSET_W-1:0]} + {1'b0, offset_r};
  end

  // BURSTS
  // As with writes, a record whose first burst is not out at the stop is never read,
  // and the second burst of a split record waits only for room.
  logic                        first_due_r;
  logic                        second_due_r;
  logic                        ar_valid_r;
  logic                        ar_second_r;  // the burst on AR is the second one
  logic                        two_bursts_r;
  addr_t                       ar_addr_r;
  logic      [  AXI_LEN_W-1:0] ar_len_r;
  logic      [AXI_ADDR_W-1:12] page_r;
  beat_cnt_t                   first_beats_r;
  logic                        ar_taken;
  logic      [ READ_CNT_W-1:0] reads_r;  // bursts taken and owing data
  logic                        read_room;
  logic                        issue_first;
  logic                        issue_second;
  logic                        abandon;
  logic                        burst_done;

  assign ar_taken = ar_valid_r && i_ar_ready;
  assign read_room = !ar_valid_r && (reads_r < READ_CNT_W'(AXI_MAX_READS));
  assign issue_first = first_due_r && read_room && !i_stop;
  assign abandon = first_due_r && i_stop;
  assign issue_second = second_due_r && read_room;
  assign alloc = issue_first;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      busy_r           <= 1'b0;
      offset_pending_r <= 1'b0;
      low_pending_r    <= 1'b0;
      split_pending_r  <= 1'b0;
      first_due_r      <= 1'b0;
      second_due_r     <= 1'b0;
      ar_valid_r       <= 1'b0;
      ar_second_r      <= 1'b0;
      reads_r          <= '0;
    end else begin
      offset_pending_r <= queue_pop;
      low_pending_r    <= offset_pending_r;
      split_pending_r  <= low_pending_r;
      if (split_pending_r) first_due_r <= 1'b1;
      else if (issue_first || abandon) first_due_r <= 1'b0;

      if (issue_first || issue_second) begin
        ar_valid_r  <= 1'b1;
        ar_second_r <= issue_second;
      end else if (ar_taken) begin
        ar_valid_r <= 1'b0;
      end
      if (ar_taken && !ar_second_r && two_bursts_r) second_due_r <= 1'b1;
      else if (issue_second) second_due_r <= 1'b0;

      if (queue_pop) busy_r <= 1'b1;
      else if (abandon || (ar_taken && (ar_second_r || !two_bursts_r))) busy_r <= 1'b0;

      reads_r <= reads_r + READ_CNT_W'(ar_taken) - READ_CNT_W'(burst_done);
    end
  end

  always_ff @(posedge i_clk) begin
    if (split_pending_r) begin
      ar_addr_r     <= rec_addr;
      ar_len_r      <= AXI_LEN_W'(first_beats - 1'b1);
      page_r        <= rec_addr[AXI_ADDR_W-1:12];
      first_beats_r <= first_beats;
      two_bursts_r  <= (first_beats != BEAT_CNT_W'(COPY_BEATS));
    end else if (ar_taken && !ar_second_r) begin
      ar_addr_r <= {page_r + 1'b1, 12'h000};
      ar_len_r  <= AXI_LEN_W'(COPY_BEATS) - AXI_LEN_W'(first_beats_r) - 1'b1;
    end
  end

  assign o_ar_valid = ar_valid_r;
  assign o_ar_addr  = ar_addr_r;
  assign o_ar_len   = ar_len_r;

  // READ DATA
  // Bursts return in the order of their addresses, as every read has one ID, and
  // records take their slots in that order, so beats land in the buffer in the
  // order of its addresses.
  buf_addr_t fill_addr_r;
  logic      beat;
  logic      rd_error_r;

  // Read data is taken in every clock out of reset.
  assign beat = i_r_valid && i_rst_n;
  assign burst_done = beat && i_r_last;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) rd_error_r <= 1'b0;
    else
      rd_error_r <= beat && ((i_r_resp == AXI_RESP_SLVERR) || (i_r_resp == AXI_RESP_DECERR) ||
          (i_r_id != AXI_READ_ID));
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_start) fill_addr_r <= '0;
    else if (beat)
      fill_addr_r <= (fill_addr_r == buf_addr_t'(BUF_BEATS - 1)) ? '0 : fill_addr_r + 1'b1;
  end

  assign o_rd_error = rd_error_r;

  // COPY BUFFER
  logic                                  buf_rd_en;
  buf_addr_t                             buf_rd_addr_r;
  logic      [           AXI_DATA_W-1:0] buf_rd_data;
  logic      [$clog2(BUF_BEATS + 1)-1:0] landed_r;  // beats in the buffer not yet read out

  skr_ram_1r1w #(
      .DEPTH(BUF_BEATS),
      .WIDTH(AXI_DATA_W)
  ) u_buffer (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_rd_en  (buf_rd_en),
      .i_rd_addr(buf_rd_addr_r),
      .o_rd_data(buf_rd_data),
      .i_wr_en  (beat),
      .i_wr_addr(fill_addr_r),
      .i_wr_data(i_r_data)
  );

  // READ OUT
  // Beats leave the buffer as soon as they land and the beat queue has room. A
  // slot is freed with its last beat, and its record is offered to the ring writer
  // once every beat is in the queue.
  beat_cnt_t read_beat_r;
  logic      last_read;
  logic      rd_pending_r;
  logic      rd_last_r;

  assign last_read = buf_rd_en && (read_beat_r == beat_cnt_t'(COPY_BEATS - 1));
  assign free_slot = last_read;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_start) begin
      landed_r      <= '0;
      read_beat_r   <= '0;
      buf_rd_addr_r <= '0;
      rd_pending_r  <= 1'b0;
      rd_last_r     <= 1'b0;
    end else begin
      landed_r     <= landed_r + $bits(landed_r)'(beat) - $bits(landed_r)'(buf_rd_en);
      rd_pending_r <= buf_rd_en;
      rd_last_r    <= last_read;
      if (last_read) begin
        read_beat_r <= '0;
      end else if (buf_rd_en) begin
        read_beat_r <= read_beat_r + 1'b1;
      end
      if (buf_rd_en)
        buf_rd_addr_r <= (buf_rd_addr_r == buf_addr_t'(BUF_BEATS - 1)) ? '0 : buf_rd_addr_r + 1'b1;
    end
  end

  // BEATS OUT
  logic                  out_full;
  logic                  out_empty;
  logic                  out_pop;
  logic                  head_ready;
  logic [ OUT_CNT_W-1:0] out_count;
  logic [AXI_DATA_W-1:0] out_data;
  logic [    USED_W-1:0] ready_r;  // whole records in the beat queue, not yet taken

  assign buf_rd_en = i_rst_n && (landed_r != '0) && (32'(out_count) + 32'(rd_pending_r) < OUT_DEPTH);
  assign out_pop = !out_empty && head_ready;

  skr_fifo #(
      .DEPTH(OUT_DEPTH),
      .WIDTH(AXI_DATA_W)
  ) u_out (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_flush(i_start),
      .i_push (rd_pending_r),
      .i_data (buf_rd_data),
      .o_full (out_full),
      .i_pop  (out_pop),
      .o_data (out_data),
      .o_empty(out_empty),
      .o_count(out_count)
  );

  // The queue's read multiplexer is too slow for the port, so the head beats wait
  // in a register slice.
  skr_skid #(
      .WIDTH(AXI_DATA_W)
  ) u_head (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_flush(i_start),
      .i_valid(!out_empty),
      .o_ready(head_ready),
      .i_data (out_data),
      .o_valid(o_beat_valid),
      .i_ready(i_beat_ready),
      .o_data (o_beat_data)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_start) ready_r <= '0;
    else ready_r <= ready_r + USED_W'(rd_last_r) - USED_W'(i_copy_take);
  end

  assign o_copy_valid = (ready_r != '0);

  // STATE
  assign o_idle = !busy_r && (reads_r == '0);
  assign o_empty = queue_empty && (used_r == '0) && !busy_r && out_empty && !rd_pending_r &&
      !o_beat_valid;

  // ASSERTIONS
`ifndef SYNTHESIS
  a_queue_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_push |-> !queue_full)
  else $error("skr_merge_read: push to a full read queue");

  a_data_owed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) beat |-> reads_r != '0)
  else $error("skr_merge_read: read data with no burst");

  a_take_complete :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_copy_take |-> o_copy_valid)
  else $error("skr_merge_read: record taken before its data landed");

  a_landed_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) beat |-> 32'(landed_r) < BUF_BEATS)
  else $error("skr_merge_read: read data with no room in the copy buffer");

  a_out_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) rd_pending_r |-> !out_full)
  else $error("skr_merge_read: beat queue overflow");

  a_burst_in_page :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_ar_valid |-> (9'(o_ar_addr[11:4]) + 9'(o_ar_len) < 9'(PAGE_BEATS)))
  else $error("skr_merge_read: burst crosses 4 KB");

  logic ar_wait;
  logic [AXI_ADDR_W+AXI_LEN_W:0] ar_word;

  assign ar_wait = o_ar_valid && !i_ar_ready;
  assign ar_word = {o_ar_valid, o_ar_addr, o_ar_len};

  a_ar_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rst_n && ar_wait |=> $stable(ar_word))
  else $error("skr_merge_read: AR changed before it was taken");

  a_beat_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_beat_valid && !i_beat_ready && i_rst_n && !i_start |=> o_beat_valid && $stable(
      o_beat_data
  ))
  else $error("skr_merge_read: beat changed before it was taken");
`endif

endmodule
