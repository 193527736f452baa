// Ring writer: issue rule, record bursts and the visible write index.
module skr_ring_writer
  import skr_pkg::*;
#(
    parameter  bit          DESC_EN    = 1'b1,
    parameter  int unsigned MAX_BURSTS = 16,    // record bursts waiting for a response
    localparam int unsigned INDEX_W    = 16,
    localparam int unsigned DROP_W     = 32
) (
    input  logic                     i_clk,
    input  logic                     i_rst_n,
    input  logic                     i_rec_valid,
    output logic                     o_rec_ready,
    // The build without the descriptor sends the header alone.
    /* verilator lint_off UNUSEDSIGNAL */
    input  record_t                  i_rec,
    /* verilator lint_on UNUSEDSIGNAL */
    input  addr_t                    i_ring_base,
    input  logic    [   INDEX_W-1:0] i_ring_size,
    input  logic                     i_ring_clear,
    input  logic    [   INDEX_W-1:0] i_rd_index,
    input  logic                     i_stop,
    input  logic                     i_stop_rewind,
    output logic    [   INDEX_W-1:0] o_wr_index,
    output logic    [   INDEX_W-1:0] o_issued_index,
    output logic                     o_idle,
    output logic                     o_job,
    output logic                     o_visible,
    output logic                     o_drop_full,
    output logic                     o_wr_error,
    output logic    [    DROP_W-1:0] o_drop_error_count,
    output logic                     o_drop_error_valid,
    // bursts to the write arbiter
    output logic                     o_aw_valid,
    input  logic                     i_aw_ready,
    output addr_t                    o_aw_addr,
    output logic    [ AXI_LEN_W-1:0] o_aw_len,
    output logic                     o_w_valid,
    input  logic                     i_w_ready,
    output logic    [AXI_DATA_W-1:0] o_w_data,
    output logic    [AXI_STRB_W-1:0] o_w_strb,
    output logic                     o_w_last,
    input  logic                     i_b_valid,
    input  logic                     i_b_error
);

  localparam int unsigned RING_BEATS = DESC_EN ? REC_BEATS : HDR_BYTES / BEAT_BYTES;
  localparam int unsigned RING_REC_BYTES = RING_BEATS * BEAT_BYTES;
  localparam int unsigned REC_OFFSET_W = 24;  // byte offset of a record in the ring
  localparam int unsigned BEAT_CNT_W = $clog2(RING_BEATS + 1);
  localparam int unsigned PAGE_BEATS = AXI_BOUNDARY / BEAT_BYTES;
  localparam int unsigned RESP_CNT_W = $clog2(MAX_BURSTS + 1);
  localparam int unsigned STOP_DROP_W = 16;  // the front runs dry long before this

  typedef logic [INDEX_W-1:0] index_t;
  typedef logic [REC_OFFSET_W-1:0] rec_offset_t;
  typedef logic [BEAT_CNT_W-1:0] beat_cnt_t;

  // ISSUE RULE
  logic                          accept;
  logic                          issue;
  logic                          full;
  index_t                        issued_r;
  index_t                        issued_next;
  rec_offset_t                   issued_offset_r;
  index_t                        visible_r;
  rec_offset_t                   visible_offset_r;
  logic                          holding_r;  // a record is being written
  logic        [ RESP_CNT_W-1:0] resp_count;
  logic                          resp_room;
  logic                          job_r;
  logic                          drop_full_r;
  logic        [STOP_DROP_W-1:0] stop_drops_r;  // records taken during the stop

  // Two response slots are kept free because a record may take two bursts.
  assign resp_room = (resp_count <= RESP_CNT_W'(MAX_BURSTS - 2));
  assign o_rec_ready = !holding_r && resp_room;
  assign accept = i_rec_valid && o_rec_ready;
  assign issued_next = (issued_r + index_t'(1) == i_ring_size) ? '0 : issued_r + index_t'(1);
  assign full = (issued_next == i_rd_index);
  assign issue = accept && !i_stop && !full;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      job_r       <= 1'b0;
      drop_full_r <= 1'b0;
    end else begin
      job_r       <= accept;
      drop_full_r <= accept && !i_stop && full;
    end
  end

  assign o_job       = job_r;
  assign o_drop_full = drop_full_r;

  // RECORD DATA
  logic      [RING_BEATS*AXI_DATA_W-1:0] data_r;
  beat_cnt_t                             w_left_r;
  beat_cnt_t                             w_index_r;
  logic                                  w_beat;

  assign w_beat = o_w_valid && i_w_ready;

  // The record shifts down one beat at a time.
  if (RING_BEATS > 1) begin : g_shift
    always_ff @(posedge i_clk) begin
      if (issue) data_r <= i_rec[RING_BEATS*AXI_DATA_W-1:0];
      else if (w_beat) data_r <= {AXI_DATA_W'(0), data_r[RING_BEATS*AXI_DATA_W-1:AXI_DATA_W]};
    end
  end else begin : g_hold
    always_ff @(posedge i_clk) begin
      if (issue) data_r <= i_rec[AXI_DATA_W-1:0];
    end
  end

  // ADDRESS AND SPLIT
  logic                          addr_pending_r;  // record address being formed
  logic                          split_pending_r;  // burst lengths being formed
  rec_offset_t                   rec_offset_r;
  logic        [AXI_ADDR_W-1:12] rec_page_r;
  addr_t                         rec_addr;
  logic        [ REC_OFFSET_W:0] rec_low_r;
  logic        [            8:0] to_boundary;
  beat_cnt_t                     first_beats;
  beat_cnt_t                     first_beats_r;
  logic                          two_bursts_r;
  logic                          aw_valid_r;
  logic                          aw_second_r;  // the burst on AW is the second one
  addr_t                         aw_addr_r;
  logic        [  AXI_LEN_W-1:0] aw_len_r;
  logic                          aw_taken;
  logic                          start_bursts;
  logic                          abandon;

  // The record address is summed over two clocks, split at the offset width, so the
  // split decision reads only the low sum.
  assign rec_addr = {
    i_ring_base[AXI_ADDR_W-1:REC_OFFSET_W] + (AXI_ADDR_W - REC_OFFSET_W)'(rec_low_r[REC_OFFSET_W]),
    rec_low_r[REC_OFFSET_W-1:0]
  };
  assign to_boundary = 9'(PAGE_BEATS) - {1'b0, rec_low_r[11:4]};
  assign first_beats = (to_boundary < 9'(RING_BEATS)) ? BEAT_CNT_W'(to_boundary) :
      BEAT_CNT_W'(RING_BEATS);
  assign aw_taken = aw_valid_r && i_aw_ready;

  // A record whose first burst is not yet out when the stop arrives is never sent.
  assign start_bursts = split_pending_r && !i_stop;
  assign abandon = split_pending_r && i_stop;

  always_ff @(posedge i_clk) begin
    if (issue) rec_offset_r <= issued_offset_r;
    if (addr_pending_r) rec_low_r <= {1'b0, i_ring_base[REC_OFFSET_W-1:0]} + {1'b0, rec_offset_r};
    if (split_pending_r) rec_page_r <= rec_addr[AXI_ADDR_W-1:12];
    if (split_pending_r) begin
      first_beats_r <= first_beats;
      two_bursts_r  <= (first_beats != BEAT_CNT_W'(RING_BEATS));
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
      addr_pending_r  <= issue;
      split_pending_r <= addr_pending_r;
      if (issue) holding_r <= 1'b1;
      else if (abandon) holding_r <= 1'b0;
      else if (holding_r && !addr_pending_r && !split_pending_r && !aw_valid_r && (w_left_r == '0))
        holding_r <= 1'b0;

      if (start_bursts) begin
        aw_valid_r  <= 1'b1;
        aw_second_r <= 1'b0;
        w_left_r    <= BEAT_CNT_W'(RING_BEATS);
      end else begin
        if (aw_taken) begin
          aw_valid_r  <= two_bursts_r && !aw_second_r;
          aw_second_r <= 1'b1;
        end
        if (w_beat) w_left_r <= w_left_r - 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (start_bursts) begin
      aw_addr_r <= rec_addr;
      aw_len_r  <= AXI_LEN_W'(first_beats - 1'b1);
    end else if (aw_taken && !aw_second_r) begin
      aw_addr_r <= {rec_page_r + 1'b1, 12'h000};
      aw_len_r  <= AXI_LEN_W'(RING_BEATS) - AXI_LEN_W'(first_beats_r) - 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (start_bursts) w_index_r <= '0;
    else if (w_beat) w_index_r <= w_index_r + 1'b1;
  end

  assign o_aw_valid = aw_valid_r;
  assign o_aw_addr = aw_addr_r;
  assign o_aw_len = aw_len_r;
  assign o_w_valid = (w_left_r != '0);
  assign o_w_data = data_r[AXI_DATA_W-1:0];
  assign o_w_strb = '1;
  assign o_w_last   = (w_left_r == beat_cnt_t'(1)) ||
      (two_bursts_r && (w_index_r == first_beats_r - 1'b1));

  // RESPONSES
  // Each burst leaves a flag that tells whether it ends its record.
  logic resp_empty;
  logic resp_last;
  logic resp_full;
  logic record_error_r;  // an earlier burst of this record failed
  logic record_error;
  logic blocked_r;  // a failed record holds the visible index for the frame
  logic visible_pulse_r;
  logic wr_error_r;
  logic advance_visible;

  skr_fifo #(
      .DEPTH(MAX_BURSTS),
      .WIDTH(1)
  ) u_resp (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (aw_taken),
      .i_data (!two_bursts_r || aw_second_r),
      .o_full (resp_full),
      .i_pop  (i_b_valid),
      .o_data (resp_last),
      .o_empty(resp_empty),
      .o_count(resp_count)
  );

  assign record_error = record_error_r || i_b_error;
  assign advance_visible = i_b_valid && resp_last && !record_error && !blocked_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      record_error_r  <= 1'b0;
      blocked_r       <= 1'b0;
      visible_pulse_r <= 1'b0;
      wr_error_r      <= 1'b0;
    end else begin
      visible_pulse_r <= advance_visible;
      wr_error_r      <= i_b_valid && i_b_error;
      if (i_b_valid) record_error_r <= record_error && !resp_last;
      if (i_ring_clear || i_stop_rewind) blocked_r <= 1'b0;
      else if (i_b_valid && resp_last && record_error) blocked_r <= 1'b1;
    end
  end

  assign o_visible  = visible_pulse_r;
  assign o_wr_error = wr_error_r;

  // INDICES
  index_t visible_next;
  rec_offset_t issued_offset_next;
  rec_offset_t visible_offset_next;
  index_t unseen;  // issued records not yet visible
  index_t unseen_r;

  assign visible_next = (visible_r + index_t'(1) == i_ring_size) ? '0 : visible_r + index_t'(1);
  assign issued_offset_next = (issued_next == '0) ? '0 :
      issued_offset_r + rec_offset_t'(RING_REC_BYTES);
  assign visible_offset_next = (visible_next == '0) ? '0 :
      visible_offset_r + rec_offset_t'(RING_REC_BYTES);
  assign unseen = (issued_r >= visible_r) ? issued_r - visible_r :
      issued_r + i_ring_size - visible_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_ring_clear) begin
      issued_r         <= '0;
      issued_offset_r  <= '0;
      visible_r        <= '0;
      visible_offset_r <= '0;
    end else begin
      if (i_stop_rewind) begin
        issued_r        <= visible_r;
        issued_offset_r <= visible_offset_r;
      end else if (issue) begin
        issued_r        <= issued_next;
        issued_offset_r <= issued_offset_next;
      end
      if (advance_visible) begin
        visible_r        <= visible_next;
        visible_offset_r <= visible_offset_next;
      end
    end
  end

  assign o_wr_index     = visible_r;
  assign o_issued_index = issued_r;

  // REWIND
  logic              drop_error_valid_r;
  logic [DROP_W-1:0] drop_error_count_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      stop_drops_r       <= '0;
      drop_error_valid_r <= 1'b0;
    end else begin
      drop_error_valid_r <= i_stop_rewind;
      if (i_stop_rewind || i_ring_clear) stop_drops_r <= '0;
      else if (accept && i_stop) stop_drops_r <= stop_drops_r + 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    unseen_r <= unseen;
    if (i_stop_rewind) drop_error_count_r <= DROP_W'(unseen_r) + DROP_W'(stop_drops_r);
  end

  assign o_drop_error_valid = drop_error_valid_r;
  assign o_drop_error_count = drop_error_count_r;

  assign o_idle = !holding_r && resp_empty;

  // ASSERTIONS
`ifndef SYNTHESIS
  a_resp_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) aw_taken |-> !resp_full)
  else $error("skr_ring_writer: response queue overflow");

  a_resp_owed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_b_valid |-> !resp_empty)
  else $error("skr_ring_writer: response with no burst");

  // The count at a rewind is taken from a registered distance, which holds because
  // the indices rest while the writer is idle.
  a_rewind_when_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_stop_rewind |-> o_idle && $past(
      o_idle
  ))
  else $error("skr_ring_writer: rewind with writes outstanding");

  a_stop_drops_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) accept && i_stop |-> stop_drops_r != '1)
  else $error("skr_ring_writer: too many records during a stop");

  a_ring_size :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) issue |-> i_ring_size >= index_t'(2))
  else $error("skr_ring_writer: record issued to a ring smaller than two");

  logic w_wait;
  logic aw_wait;
  logic [AXI_DATA_W+1:0] w_word;
  logic [AXI_ADDR_W+AXI_LEN_W:0] aw_word;

  assign w_wait  = o_w_valid && !i_w_ready;
  assign aw_wait = o_aw_valid && !i_aw_ready;
  assign w_word  = {o_w_valid, o_w_last, o_w_data};
  assign aw_word = {o_aw_valid, o_aw_addr, o_aw_len};

  a_w_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) w_wait |=> $stable(w_word))
  else $error("skr_ring_writer: W changed before it was taken");

  a_aw_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) aw_wait |=> $stable(aw_word))
  else $error("skr_ring_writer: AW changed before it was taken");

  a_burst_in_page :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_aw_valid |-> (9'(o_aw_addr[11:4]) + 9'(o_aw_len) < 9'(PAGE_BEATS)))
  else $error("skr_ring_writer: burst crosses 4 KB");

  a_index_in_ring :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_ring_clear)
      issue |-> issued_r < i_ring_size && visible_r < i_ring_size)
  else $error("skr_ring_writer: index outside the ring");
`endif

endmodule
