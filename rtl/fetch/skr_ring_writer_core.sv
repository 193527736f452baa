// Ring writer core: slot rule at the request, record bursts and the visible write index.
module skr_ring_writer_core
  import skr_pkg::*;
#(
    parameter  bit          DESC_EN    = 1'b1,
    parameter  int unsigned MAX_BURSTS = 16,    // record bursts waiting for a response
    localparam int unsigned INDEX_W    = 16,
    localparam int unsigned DROP_W     = 32
) (
    input  logic                   i_clk,
    input  logic                   i_rst_n,
    // slots, taken by the merge when it picks a record
    input  logic                   i_slot_req,
    output logic                   o_slot_grant,
    // records of the taken slots, in slot order, from the copy buffer
    input  logic                   i_rec_valid,
    output logic                   o_rec_take,
    input  logic                   i_beat_valid,
    output logic                   o_beat_ready,
    input  logic  [AXI_DATA_W-1:0] i_beat_data,
    input  addr_t                  i_ring_base,
    input  logic  [   INDEX_W-1:0] i_ring_size,
    input  logic                   i_ring_clear,
    input  logic  [   INDEX_W-1:0] i_rd_index,
    input  logic                   i_stop,
    input  logic                   i_stop_rewind,
    output logic  [   INDEX_W-1:0] o_wr_index,
    output logic  [   INDEX_W-1:0] o_issued_index,
    output logic                   o_idle,
    output logic                   o_visible,
    output logic                   o_drop_full,
    output logic                   o_wr_error,
    output logic  [    DROP_W-1:0] o_drop_error_count,
    output logic                   o_drop_error_valid,
    // bursts to the write arbiter
    output logic                   o_aw_valid,
    input  logic                   i_aw_ready,
    output addr_t                  o_aw_addr,
    output logic  [ AXI_LEN_W-1:0] o_aw_len,
    output logic                   o_w_valid,
    input  logic                   i_w_ready,
    output logic  [AXI_DATA_W-1:0] o_w_data,
    output logic  [AXI_STRB_W-1:0] o_w_strb,
    output logic                   o_w_last,
    input  logic                   i_b_valid,
    input  logic                   i_b_error
);

  localparam int unsigned RING_BEATS = DESC_EN ? REC_BEATS : HDR_BYTES / BEAT_BYTES;
  localparam int unsigned RING_REC_BYTES = RING_BEATS * BEAT_BYTES;
  localparam int unsigned REC_OFFSET_W = 24;  // byte offset of a record in the ring
  localparam int unsigned BEAT_CNT_W = $clog2(RING_BEATS + 1);
  localparam int unsigned RESP_CNT_W = $clog2(MAX_BURSTS + 1);
  localparam int unsigned PLAN_DEPTH = 2;
  localparam int unsigned ADDR_CLOCKS = 2;  // offset to a settled address and split

  typedef logic [INDEX_W-1:0] index_t;
  typedef logic [REC_OFFSET_W-1:0] rec_offset_t;
  typedef logic [BEAT_CNT_W-1:0] beat_cnt_t;

  // Beats of one record on W, and where its first burst ends.
  typedef struct packed {
    beat_cnt_t first_beats;
    logic      two_bursts;
  } plan_t;

  function automatic index_t index_after(input index_t index, input index_t size);
    return (index + index_t'(1) == size) ? '0 : index + index_t'(1);
  endfunction

  // SLOT RULE
  index_t issued_r;
  index_t issued_next;
  index_t visible_r;
  logic   full;
  logic   issue;
  logic   drop_full_r;

  assign issued_next  = index_after(issued_r, i_ring_size);
  assign full         = (issued_next == i_rd_index);
  assign o_slot_grant = !full && !i_stop;
  assign issue        = i_slot_req && o_slot_grant;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) drop_full_r <= 1'b0;
    else drop_full_r <= i_slot_req && !i_stop && full;
  end

  assign o_drop_full = drop_full_r;

  // NEXT RECORD ADDRESS
  // The address of the oldest slot not yet written is kept ready, so taking a record
  // puts its first burst on AW in the next clock, and a stop can never find a taken
  // record without it.
  index_t                                  write_index_r;
  rec_offset_t                             write_offset_r;
  index_t                                  write_next;
  rec_offset_t                             write_offset_next;
  logic        [           REC_OFFSET_W:0] low_r;
  addr_t                                   rec_addr_r;
  beat_cnt_t                               first_beats;
  beat_cnt_t                               first_beats_r;
  logic        [$clog2(ADDR_CLOCKS+1)-1:0] addr_age_r;
  logic                                    addr_ready;

  assign write_next = index_after(write_index_r, i_ring_size);
  assign write_offset_next = (write_next == '0) ? '0 :
      write_offset_r + rec_offset_t'(RING_REC_BYTES);
  assign first_beats = BEAT_CNT_W'(burst_beats(low_r[11:4], BEATS_LEFT_W'(RING_BEATS)));
  assign addr_ready = (32'(addr_age_r) == ADDR_CLOCKS);

  always_ff @(posedge i_clk) begin
    low_r <= {1'b0, i_ring_base[REC_OFFSET_W-1:0]} + {1'b0, write_offset_r};
    rec_addr_r <= {
      i_ring_base[AXI_ADDR_W-1:REC_OFFSET_W] + (AXI_ADDR_W - REC_OFFSET_W)'(low_r[REC_OFFSET_W]),
      low_r[REC_OFFSET_W-1:0]
    };
    first_beats_r <= first_beats;
  end

  // RECORD BURSTS
  logic                    take;
  logic                    aw_valid_r;
  logic                    aw_second_r;  // the burst on AW is the second one
  logic                    two_bursts_r;
  addr_t                   aw_addr_r;
  logic  [  AXI_LEN_W-1:0] aw_len_r;
  logic  [AXI_ADDR_W-1:12] next_page_r;
  logic  [  AXI_LEN_W-1:0] second_len_r;
  logic                    aw_taken;
  logic                    plan_full;
  logic  [ RESP_CNT_W-1:0] resp_count;
  logic                    resp_room;

  // Two response slots are kept free because a record may take two bursts.
  assign resp_room = (resp_count <= RESP_CNT_W'(MAX_BURSTS - 2));
  assign take = i_rec_valid && !i_stop && addr_ready && !aw_valid_r && !plan_full && resp_room;
  assign o_rec_take = take;
  assign aw_taken = aw_valid_r && i_aw_ready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      aw_valid_r  <= 1'b0;
      aw_second_r <= 1'b0;
    end else if (take) begin
      aw_valid_r  <= 1'b1;
      aw_second_r <= 1'b0;
    end else if (aw_taken) begin
      aw_valid_r  <= two_bursts_r && !aw_second_r;
      aw_second_r <= 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (take) begin
      aw_addr_r    <= rec_addr_r;
      aw_len_r     <= AXI_LEN_W'(first_beats_r - 1'b1);
      two_bursts_r <= (first_beats_r != BEAT_CNT_W'(RING_BEATS));
      next_page_r  <= rec_addr_r[AXI_ADDR_W-1:12] + 1'b1;
      second_len_r <= AXI_LEN_W'(RING_BEATS) - AXI_LEN_W'(first_beats_r) - 1'b1;
    end else if (aw_taken && !aw_second_r) begin
      aw_addr_r <= {next_page_r, 12'h000};
      aw_len_r  <= second_len_r;
    end
  end

  assign o_aw_valid = aw_valid_r;
  assign o_aw_addr  = aw_addr_r;
  assign o_aw_len   = aw_len_r;

  // WRITE DATA
  // Beats pass straight from the copy buffer to W, so records follow each other
  // on W without a gap.
  logic      plan_empty;
  plan_t     plan_in;
  plan_t     plan;
  logic      w_beat;
  logic      record_end;
  beat_cnt_t w_index_r;

  assign plan_in.first_beats = first_beats_r;
  assign plan_in.two_bursts  = (first_beats_r != BEAT_CNT_W'(RING_BEATS));

  // Occupancy counts are not needed here.
  /* verilator lint_off PINCONNECTEMPTY */
  skr_fifo #(
      .DEPTH(PLAN_DEPTH),
      .WIDTH($bits(plan_t))
  ) u_plan (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_flush(1'b0),
      .i_push (take),
      .i_data (plan_in),
      .o_full (plan_full),
      .i_pop  (record_end),
      .o_data (plan),
      .o_empty(plan_empty),
      .o_count()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  assign o_w_valid = !plan_empty && i_beat_valid;
  assign o_beat_ready = !plan_empty && i_w_ready;
  assign w_beat = o_w_valid && i_w_ready;
  assign record_end = w_beat && (w_index_r == beat_cnt_t'(RING_BEATS - 1));
  assign o_w_data = i_beat_data;
  assign o_w_strb = '1;
  assign o_w_last = (w_index_r == beat_cnt_t'(RING_BEATS - 1)) ||
      (plan.two_bursts && (w_index_r == plan.first_beats - 1'b1));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) w_index_r <= '0;
    else if (record_end) w_index_r <= '0;
    else if (w_beat) w_index_r <= w_index_r + 1'b1;
  end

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
      .i_flush(1'b0),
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
  index_t      visible_next;
  rec_offset_t visible_offset_r;
  rec_offset_t visible_offset_next;
  index_t      unseen;  // issued records not yet visible
  index_t      unseen_r;

  assign visible_next = index_after(visible_r, i_ring_size);
  assign visible_offset_next = (visible_next == '0) ? '0 :
      visible_offset_r + rec_offset_t'(RING_REC_BYTES);
  assign unseen = (issued_r >= visible_r) ? issued_r - visible_r :
      issued_r + i_ring_size - visible_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_ring_clear) begin
      issued_r         <= '0;
      write_index_r    <= '0;
      write_offset_r   <= '0;
      visible_r        <= '0;
      visible_offset_r <= '0;
    end else begin
      if (i_stop_rewind) begin
        issued_r       <= visible_r;
        write_index_r  <= visible_r;
        write_offset_r <= visible_offset_r;
      end else begin
        if (issue) issued_r <= issued_next;
        if (take) begin
          write_index_r  <= write_next;
          write_offset_r <= write_offset_next;
        end
      end
      if (advance_visible) begin
        visible_r        <= visible_next;
        visible_offset_r <= visible_offset_next;
      end
    end
  end

  // The next address settles two clocks after the write offset moves.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_ring_clear || i_stop_rewind || take) addr_age_r <= '0;
    else if (!addr_ready) addr_age_r <= addr_age_r + 1'b1;
  end

  assign o_wr_index     = visible_r;
  assign o_issued_index = issued_r;

  // REWIND
  // Slots taken and not made visible are lost to the stop. Their records were read
  // from staging or not, and written or not.
  logic              drop_error_valid_r;
  logic [DROP_W-1:0] drop_error_count_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) drop_error_valid_r <= 1'b0;
    else drop_error_valid_r <= i_stop_rewind;
  end

  always_ff @(posedge i_clk) begin
    unseen_r <= unseen;
    if (i_stop_rewind) drop_error_count_r <= DROP_W'(unseen_r);
  end

  assign o_drop_error_valid = drop_error_valid_r;
  assign o_drop_error_count = drop_error_count_r;

  assign o_idle = !aw_valid_r && plan_empty && resp_empty;

  // ASSERTIONS
`ifndef SYNTHESIS
  a_resp_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) aw_taken |-> !resp_full)
  else $error("skr_ring_writer_core: response queue overflow");

  a_resp_owed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_b_valid |-> !resp_empty)
  else $error("skr_ring_writer_core: response with no burst");

  // The count at a rewind is taken from a registered distance, which holds because
  // the indices rest while the writer is idle.
  a_rewind_when_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_stop_rewind |-> o_idle && $past(
      o_idle
  ) && !$past(
      issue
  ))
  else $error("skr_ring_writer_core: rewind with writes outstanding");

  a_ring_size :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) issue |-> i_ring_size >= index_t'(2))
  else $error("skr_ring_writer_core: slot taken in a ring smaller than two");

  a_take_has_slot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) take |-> write_index_r != issued_r)
  else $error("skr_ring_writer_core: record taken without a slot");

  a_beat_owed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_beat_ready && i_beat_valid |-> !plan_empty)
  else $error("skr_ring_writer_core: beat taken with no record");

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
  else $error("skr_ring_writer_core: W changed before it was taken");

  a_aw_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rst_n && aw_wait |=> $stable(aw_word))
  else $error("skr_ring_writer_core: AW changed before it was taken");

  a_burst_in_page :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_aw_valid |-> (9'(o_aw_addr[11:4]) + 9'(o_aw_len) < 9'(PAGE_BEATS)))
  else $error("skr_ring_writer_core: burst crosses 4 KB");

  a_index_in_ring :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_ring_clear)
      issue |-> issued_r < i_ring_size && visible_r < i_ring_size)
  else $error("skr_ring_writer_core: index outside the ring");
`endif

endmodule
