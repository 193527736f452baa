// Slot, ring, index and visibility properties of skr_ring_writer, seen at its ports.
module skr_ring_writer_props
  import skr_pkg::*;
#(
    parameter  bit          DESC_EN    = 1'b1,
    parameter  int unsigned MAX_BURSTS = 16,
    localparam int unsigned INDEX_W    = 16
) (
    input  logic                   i_clk,
    input  logic                   i_rst_n,
    input  logic                   i_slot_req,
    input  logic                   i_slot_grant,
    input  logic                   i_rec_take,
    input  logic                   i_beat_valid,
    input  logic                   i_beat_ready,
    input  logic  [AXI_DATA_W-1:0] i_beat_data,
    input  addr_t                  i_ring_base,
    input  logic  [   INDEX_W-1:0] i_ring_size,
    input  logic                   i_ring_clear,
    input  logic  [   INDEX_W-1:0] i_rd_index,
    input  logic                   i_stop,
    input  logic                   i_stop_rewind,
    input  logic  [   INDEX_W-1:0] i_wr_index,
    input  logic  [   INDEX_W-1:0] i_issued_index,
    input  logic                   i_visible,
    input  logic                   i_drop_full,
    input  logic                   i_aw_valid,
    input  logic                   i_aw_ready,
    input  addr_t                  i_aw_addr,
    input  logic  [ AXI_LEN_W-1:0] i_aw_len,
    input  logic                   i_w_valid,
    input  logic                   i_w_ready,
    input  logic  [AXI_DATA_W-1:0] i_w_data,
    input  logic                   i_w_last,
    input  logic                   i_b_valid,
    input  logic                   i_b_error,
    input  logic                   i_pick,          // follow the record whose first burst is taken
    output logic                   o_slot_open,     // a slot is taken and its record not yet
    output logic                   o_w_open,        // a burst has its address and owes beats
    output logic                   o_b_open         // a burst has its last beat and owes a response
);

  localparam int unsigned RING_BEATS = DESC_EN ? REC_BEATS : HDR_BYTES / BEAT_BYTES;
  localparam int unsigned RING_REC_BYTES = RING_BEATS * BEAT_BYTES;
  localparam int unsigned PAGE_BYTES = AXI_BOUNDARY;
  localparam int unsigned COUNT_W = INDEX_W + 1;
  localparam int unsigned PEND_W = $clog2(MAX_BURSTS + 2) + 1;
  localparam int unsigned BEAT_W = $clog2(RING_BEATS + 1) + 1;

  typedef logic [INDEX_W-1:0] index_t;
  typedef logic [COUNT_W-1:0] count_t;
  typedef logic [PEND_W-1:0] pend_t;

  function automatic index_t index_after(input index_t index, input index_t size);
    return (index + index_t'(1) == size) ? '0 : index + index_t'(1);
  endfunction

  // Distance from b forward to a around the ring.
  function automatic count_t ring_gap(input index_t a, input index_t b, input index_t size);
    return (a >= b) ? count_t'(a - b) : count_t'(a) + count_t'(size) - count_t'(b);
  endfunction

  function automatic addr_t slot_addr(input addr_t base, input index_t index);
    return base + addr_t'(index) * addr_t'(RING_REC_BYTES);
  endfunction

  // PORT HISTORY
  index_t issued_prev_r;
  index_t wr_prev_r;
  index_t rd_prev_r;
  logic   jump_r;  // the indices were cleared or rewound in the last clock
  logic   b_prev_r;
  logic   issue_prev_r;
  logic   refused_prev_r;

  always_ff @(posedge i_clk) begin
    issued_prev_r  <= i_issued_index;
    wr_prev_r      <= i_wr_index;
    rd_prev_r      <= i_rd_index;
    jump_r         <= !i_rst_n || i_ring_clear || i_stop_rewind;
    b_prev_r       <= i_rst_n && i_b_valid;
    issue_prev_r   <= i_rst_n && i_slot_req && i_slot_grant && !i_ring_clear && !i_stop_rewind;
    refused_prev_r <= i_rst_n && i_slot_req && !i_slot_grant && !i_stop;
  end

  logic   issue_step;
  logic   visible_step;
  count_t rd_step;

  assign issue_step = !jump_r && (i_issued_index != issued_prev_r);
  assign visible_step = !jump_r && (i_wr_index != wr_prev_r);
  assign rd_step = jump_r ? '0 : ring_gap(i_rd_index, rd_prev_r, i_ring_size);

  // RING OCCUPANCY
  // Records held in the ring (taken slots the host has not freed) and records taken
  // but not yet visible, counted from events rather than from the indices. A new ring
  // may arrive in the clock of its clear, so the counts are checked from the next one.
  count_t held_r;
  count_t held;
  count_t unseen_r;
  count_t unseen;

  always_comb begin
    held   = held_r + count_t'(issue_step) - rd_step;
    unseen = unseen_r + count_t'(issue_step) - count_t'(visible_step);
    if (jump_r) begin
      held   = ring_gap(i_wr_index, i_rd_index, i_ring_size);
      unseen = '0;
    end
  end

  always_ff @(posedge i_clk) begin
    held_r   <= held;
    unseen_r <= unseen;
  end

  // SLOTS AND RECORDS
  // A taken slot waits for its record, and a taken record puts its first burst on AW
  // in the next clock.
  count_t slots_r;
  count_t slots;
  count_t taken_r;  // records taken whose first burst is not yet out
  logic   aw_taken;
  logic   rec_first;

  assign aw_taken = i_aw_valid && i_aw_ready;
  assign slots = jump_r ? '0 : slots_r + count_t'(issue_step);
  assign o_slot_open = (slots != '0);

  always_ff @(posedge i_clk) begin
    slots_r <= slots - count_t'(i_rec_take);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_ring_clear || i_stop_rewind) taken_r <= '0;
    else taken_r <= taken_r + count_t'(i_rec_take) - count_t'(aw_taken && rec_first);
  end

  // RECORD BURSTS
  // Records are written in slot order, each as one burst or as two split at 4 KB.
  index_t              write_r;  // slot of the next record to be written
  logic   [BEAT_W-1:0] rec_left_r;  // beats of the record still without an address
  addr_t               next_addr_r;
  logic   [BEAT_W-1:0] aw_beats;
  addr_t               aw_end;

  assign rec_first = (rec_left_r == '0);
  assign aw_beats = BEAT_W'(i_aw_len) + 1'b1;
  assign aw_end = i_aw_addr + addr_t'(aw_beats) * addr_t'(BEAT_BYTES);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_ring_clear) begin
      write_r    <= '0;
      rec_left_r <= '0;
    end else if (i_stop_rewind) begin
      write_r    <= i_wr_index;
      rec_left_r <= '0;
    end else if (aw_taken) begin
      if (rec_first) begin
        write_r    <= index_after(write_r, i_ring_size);
        rec_left_r <= BEAT_W'(RING_BEATS) - aw_beats;
      end else begin
        rec_left_r <= rec_left_r - aw_beats;
      end
      next_addr_r <= aw_end;
    end
  end

  // BURSTS IN FLIGHT
  // Addresses, last beats and responses are counted per burst. Beats are only ever
  // offered to a burst whose address was taken, as the write arbiter does.
  pend_t aw_count_r;
  pend_t w_count_r;
  pend_t b_count_r;
  logic  w_done;

  assign w_done = i_w_valid && i_w_ready && i_w_last;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      aw_count_r <= '0;
      w_count_r  <= '0;
      b_count_r  <= '0;
    end else begin
      aw_count_r <= aw_count_r + pend_t'(aw_taken);
      w_count_r  <= w_count_r + pend_t'(w_done);
      b_count_r  <= b_count_r + pend_t'(i_b_valid);
    end
  end

  assign o_w_open = (aw_count_r != w_count_r);
  assign o_b_open = (w_count_r != b_count_r);

  // CHOSEN RECORD
  // One record is followed from its first burst through its beats and responses.
  // The pick is free, so every record is covered.
  logic                   follow_r;
  index_t                 slot_r;
  logic                   split_r;
  logic   [AXI_LEN_W-1:0] len_first_r;
  logic   [AXI_LEN_W-1:0] len_second_r;
  logic                   aw_second_wait_r;  // the second burst has no address yet
  logic                   w_second_r;  // its beats are those of the second burst
  pend_t                  w_ahead_r;
  pend_t                  b_ahead_r;
  logic   [   BEAT_W-1:0] beats_r;
  logic                   w_wait_r;
  logic   [          1:0] b_left_r;
  logic                   ok_r;
  logic                   error_seen_r;  // a response failed since the indices were set
  logic                   expect_r;
  logic                   expect_valid_r;
  logic                   start;
  logic                   w_turn;
  logic                   b_turn;
  logic   [AXI_LEN_W-1:0] len_now;

  assign start   = i_pick && aw_taken && rec_first && !follow_r;
  assign w_turn  = follow_r && w_wait_r && (w_ahead_r == '0);
  assign b_turn  = follow_r && (b_ahead_r == '0);
  assign len_now = w_second_r ? len_second_r : len_first_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_ring_clear || i_stop_rewind) begin
      follow_r       <= 1'b0;
      expect_valid_r <= 1'b0;
    end else begin
      expect_valid_r <= b_turn && i_b_valid;
      expect_r       <= (b_left_r == 2'd1) && ok_r && !i_b_error && !error_seen_r;
      if (start) begin
        follow_r         <= 1'b1;
        slot_r           <= write_r;
        split_r          <= (aw_beats != BEAT_W'(RING_BEATS));
        len_first_r      <= i_aw_len;
        aw_second_wait_r <= (aw_beats != BEAT_W'(RING_BEATS));
        w_second_r       <= 1'b0;
        w_ahead_r        <= aw_count_r - w_count_r - pend_t'(w_done);
        b_ahead_r        <= aw_count_r - b_count_r - pend_t'(i_b_valid);
        beats_r          <= '0;
        w_wait_r         <= 1'b1;
        b_left_r         <= (aw_beats != BEAT_W'(RING_BEATS)) ? 2'd2 : 2'd1;
        ok_r             <= 1'b1;
      end else if (follow_r) begin
        if (aw_taken && aw_second_wait_r) begin
          aw_second_wait_r <= 1'b0;
          len_second_r     <= i_aw_len;
        end
        if (w_turn && i_w_valid && i_w_ready) beats_r <= i_w_last ? '0 : beats_r + 1'b1;
        if (w_done) begin
          if (w_turn) begin
            w_wait_r   <= split_r && !w_second_r;
            w_second_r <= 1'b1;
          end else if (w_wait_r) begin
            w_ahead_r <= w_ahead_r - 1'b1;
          end
        end
        if (i_b_valid) begin
          if (b_turn) begin
            b_left_r <= b_left_r - 1'b1;
            ok_r     <= ok_r && !i_b_error;
            if (b_left_r == 2'd1) follow_r <= 1'b0;
          end else begin
            b_ahead_r <= b_ahead_r - 1'b1;
          end
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_ring_clear || i_stop_rewind) error_seen_r <= 1'b0;
    else if (i_b_valid && i_b_error) error_seen_r <= 1'b1;
  end

  index_t slot_after;

  assign slot_after = index_after(slot_r, i_ring_size);

  // PROPERTIES
  logic in_ring;
  logic first_at_slot;
  logic second_at_page;
  logic split_at_page;

  assign in_ring = (i_aw_addr >= i_ring_base) && (aw_end <= slot_addr(i_ring_base, i_ring_size));
  assign first_at_slot = !rec_first || (i_aw_addr == slot_addr(i_ring_base, write_r));
  assign second_at_page = rec_first ||
      ((i_aw_addr == next_addr_r) && (i_aw_addr[11:0] == '0) && (aw_beats == rec_left_r));
  assign split_at_page = !rec_first || (aw_beats == BEAT_W'(RING_BEATS)) ||
      ((aw_beats < BEAT_W'(RING_BEATS)) && (aw_end[11:0] == '0));

`ifdef FORMAL
  always_ff @(posedge i_clk) begin
    if (i_rst_n) begin
      assert (i_slot_grant == (!i_stop && (index_after(
          i_issued_index, i_ring_size
      ) != i_rd_index)));
      assert ((issue_step == issue_prev_r) && (i_drop_full == refused_prev_r));
      if (!i_ring_clear) begin
        assert (held <= count_t'(i_ring_size) - 1'b1);
        assert (held == ring_gap(i_issued_index, i_rd_index, i_ring_size));
        assert (unseen == ring_gap(i_issued_index, i_wr_index, i_ring_size));
        assert (unseen <= held);
      end
      assert (!i_rec_take || (slots != '0));
      assert ((taken_r == '0) || i_aw_valid);
      assert (!(aw_taken && rec_first) || (taken_r != '0));
      assert ((taken_r == '0) || !i_aw_ready || (aw_taken && rec_first));
      assert (!i_aw_valid || in_ring);
      assert (!i_aw_valid || (first_at_slot && second_at_page && split_at_page));
      assert ((i_w_valid && i_w_ready) == (i_beat_valid && i_beat_ready));
      assert (!i_w_valid || (i_w_data == i_beat_data));
      assert (!w_turn || !i_w_valid || !i_w_ready || (i_w_last == (beats_r == BEAT_W'(len_now))));
      assert ((i_visible == visible_step) && (!i_visible || b_prev_r));
      assert (!expect_valid_r || (i_visible == expect_r));
      assert (!expect_valid_r || !expect_r || i_ring_clear || (i_wr_index == slot_after));
      cover (expect_valid_r && expect_r && split_r);
      cover (held == count_t'(i_ring_size) - 1'b1);
      cover (i_drop_full && (i_wr_index != '0));
      cover (i_stop_rewind && (unseen != '0));
      cover (aw_taken && !rec_first && (i_wr_index != '0) && (write_r == '0));
    end
  end
`else
  a_slot_rule :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_slot_grant == (!i_stop && index_after(
      i_issued_index, i_ring_size
  ) != i_rd_index))
  else $error("skr_ring_writer_props: slot decision differs from the ring rule");

  a_slot_taken :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      issue_step == issue_prev_r && i_drop_full == refused_prev_r)
  else $error("skr_ring_writer_props: granted slot not taken or refused slot not counted");

  a_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !i_ring_clear |-> held <= count_t'(i_ring_size) - 1'b1 &&
      held == ring_gap(
      i_issued_index, i_rd_index, i_ring_size
  ))
  else $error("skr_ring_writer_props: ring holds more than size - 1 records");

  a_unseen :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !i_ring_clear |-> unseen == ring_gap(
      i_issued_index, i_wr_index, i_ring_size
  ) && unseen <= held)
  else $error("skr_ring_writer_props: visible index passed the issued one");

  a_take_has_slot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rec_take |-> slots != '0)
  else $error("skr_ring_writer_props: record taken without a slot");

  a_aw_prompt :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (taken_r == '0 || i_aw_valid) && (!(aw_taken && rec_first) || taken_r != '0))
  else $error("skr_ring_writer_props: first burst not on AW the clock after its record");

  // A taken record's first burst is accepted in the clock after the take when AW is
  // ready then, and in the first later clock in which it is.
  a_aw_progress :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      taken_r != '0 && i_aw_ready |-> aw_taken && rec_first)
  else $error("skr_ring_writer_props: taken record not on AW in the first clock AW was ready");

  a_in_ring :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_aw_valid |-> in_ring)
  else $error("skr_ring_writer_props: burst outside the ring");

  a_slot_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_aw_valid |-> first_at_slot && second_at_page && split_at_page)
  else $error("skr_ring_writer_props: record burst not at its slot or not split at 4 KB");

  a_beats_pass :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_w_valid && i_w_ready) == (i_beat_valid && i_beat_ready) &&
      (!i_w_valid || i_w_data == i_beat_data))
  else $error("skr_ring_writer_props: beat lost or repeated between the copy buffer and W");

  a_w_length :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      w_turn && i_w_valid && i_w_ready |-> i_w_last == (beats_r == BEAT_W'(len_now)))
  else $error("skr_ring_writer_props: burst beats differ from its length");

  a_visible_step :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_visible == visible_step && (!i_visible || b_prev_r))
  else $error("skr_ring_writer_props: visible index moved without its pulse or response");

  a_visible_okay :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      expect_valid_r |-> i_visible == expect_r &&
      (!expect_r || i_ring_clear || i_wr_index == slot_after))
  else $error("skr_ring_writer_props: visible index not moved exactly on an all-OKAY record");
`endif

endmodule
