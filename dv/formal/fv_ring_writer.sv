// Proof environment of the ring writer core: slots, records, a ring, a host, stops and a subordinate.
module fv_ring_writer
  import skr_pkg::*;
#(
    parameter bit          DESC_EN    = 1'b1,
    parameter int unsigned MAX_BURSTS = 4,
    parameter int unsigned MAX_SIZE   = 6      // largest ring in records
) (
    input logic                   i_clk,
    input logic                   i_rst_n,
    input logic                   i_slot_req,
    input logic                   i_rec_valid,
    input logic                   i_beat_valid,
    input logic  [AXI_DATA_W-1:0] i_beat_data,
    input addr_t                  i_ring_base,
    input logic  [          15:0] i_ring_size,
    input logic                   i_ring_clear,
    input logic  [          15:0] i_rd_index,
    input logic                   i_stop,
    input logic                   i_stop_rewind,
    input logic                   i_aw_ready,
    input logic                   i_w_ready,
    input logic                   i_b_valid,
    input logic                   i_b_error,
    input logic                   i_pick
);

  localparam int unsigned RING_BEATS = DESC_EN ? REC_BEATS : HDR_BYTES / BEAT_BYTES;
  localparam int unsigned RING_REC_BYTES = RING_BEATS * BEAT_BYTES;

  typedef logic [15:0] index_t;

  // DESIGN
  logic                    slot_grant;
  logic                    rec_take;
  logic                    beat_ready;
  index_t                  wr_index;
  index_t                  issued_index;
  logic                    idle;
  logic                    visible;
  logic                    drop_full;
  logic                    wr_error;
  logic   [          31:0] drop_error_count;
  logic                    drop_error_valid;
  logic                    aw_valid;
  addr_t                   aw_addr;
  logic   [ AXI_LEN_W-1:0] aw_len;
  logic                    w_valid;
  logic   [AXI_DATA_W-1:0] w_data;
  logic   [AXI_STRB_W-1:0] w_strb;
  logic                    w_last;

  skr_ring_writer_core #(
      .DESC_EN   (DESC_EN),
      .MAX_BURSTS(MAX_BURSTS)
  ) u_writer (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_slot_req        (i_slot_req),
      .o_slot_grant      (slot_grant),
      .i_rec_valid       (i_rec_valid),
      .o_rec_take        (rec_take),
      .i_beat_valid      (i_beat_valid),
      .o_beat_ready      (beat_ready),
      .i_beat_data       (i_beat_data),
      .i_ring_base       (i_ring_base),
      .i_ring_size       (i_ring_size),
      .i_ring_clear      (i_ring_clear),
      .i_rd_index        (i_rd_index),
      .i_stop            (i_stop),
      .i_stop_rewind     (i_stop_rewind),
      .o_wr_index        (wr_index),
      .o_issued_index    (issued_index),
      .o_idle            (idle),
      .o_visible         (visible),
      .o_drop_full       (drop_full),
      .o_wr_error        (wr_error),
      .o_drop_error_count(drop_error_count),
      .o_drop_error_valid(drop_error_valid),
      .o_aw_valid        (aw_valid),
      .i_aw_ready        (i_aw_ready),
      .o_aw_addr         (aw_addr),
      .o_aw_len          (aw_len),
      .o_w_valid         (w_valid),
      .i_w_ready         (i_w_ready),
      .o_w_data          (w_data),
      .o_w_strb          (w_strb),
      .o_w_last          (w_last),
      .i_b_valid         (i_b_valid),
      .i_b_error         (i_b_error)
  );

  // PROPERTIES
  logic slot_open;
  logic w_open;
  logic b_open;

  skr_ring_writer_props #(
      .DESC_EN   (DESC_EN),
      .MAX_BURSTS(MAX_BURSTS)
  ) u_props (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_slot_req    (i_slot_req),
      .i_slot_grant  (slot_grant),
      .i_rec_take    (rec_take),
      .i_beat_valid  (i_beat_valid),
      .i_beat_ready  (beat_ready),
      .i_beat_data   (i_beat_data),
      .i_ring_base   (i_ring_base),
      .i_ring_size   (i_ring_size),
      .i_ring_clear  (i_ring_clear),
      .i_rd_index    (i_rd_index),
      .i_stop        (i_stop),
      .i_stop_rewind (i_stop_rewind),
      .i_wr_index    (wr_index),
      .i_issued_index(issued_index),
      .i_visible     (visible),
      .i_drop_full   (drop_full),
      .i_aw_valid    (aw_valid),
      .i_aw_ready    (i_aw_ready),
      .i_aw_addr     (aw_addr),
      .i_aw_len      (aw_len),
      .i_w_valid     (w_valid),
      .i_w_ready     (i_w_ready),
      .i_w_data      (w_data),
      .i_w_last      (w_last),
      .i_b_valid     (i_b_valid),
      .i_b_error     (i_b_error),
      .i_pick        (i_pick),
      .o_slot_open   (slot_open),
      .o_w_open      (w_open),
      .o_b_open      (b_open)
  );

  // RING AND HOST
  // The working ring changes only when a frame begins with a new ring, and the register
  // file clears the read index with it. The host frees records up to the visible index.
  addr_t base_prev_r;
  index_t size_prev_r;
  index_t rd_prev_r;
  index_t wr_prev_r;
  logic clear_prev_r;
  logic idle_prev_r;
  logic stop_held_r;  // a stop lasts until its rewind
  logic [16:0] rd_step;
  logic [16:0] rd_room;
  logic [40:0] ring_end;

  always_ff @(posedge i_clk) begin
    base_prev_r  <= i_ring_base;
    size_prev_r  <= i_ring_size;
    rd_prev_r    <= i_rd_index;
    wr_prev_r    <= wr_index;
    clear_prev_r <= !i_rst_n || i_ring_clear;
    idle_prev_r  <= idle;
    stop_held_r  <= i_rst_n && i_stop && !i_stop_rewind;
  end

  assign rd_step = (i_rd_index >= rd_prev_r) ? 17'(i_rd_index - rd_prev_r) :
      17'(i_rd_index) + 17'(i_ring_size) - 17'(rd_prev_r);
  assign rd_room = (wr_prev_r >= rd_prev_r) ? 17'(wr_prev_r - rd_prev_r) :
      17'(wr_prev_r) + 17'(i_ring_size) - 17'(rd_prev_r);
  assign ring_end = 41'(i_ring_base) + 41'(i_ring_size) * 41'(RING_REC_BYTES);

  always_comb begin
    if (i_rst_n) begin
      assume ((i_ring_size >= index_t'(2)) && (i_ring_size <= index_t'(MAX_SIZE)));
      assume (i_ring_base[3:0] == '0);
      assume (!ring_end[40]);
      assume (i_rd_index < i_ring_size);
      if (!clear_prev_r && !i_ring_clear) begin
        assume ((i_ring_base == base_prev_r) && (i_ring_size == size_prev_r));
        assume (rd_step <= rd_room);
      end
      if (clear_prev_r) assume (i_rd_index == '0);
      if (stop_held_r) assume (i_stop);
      if (i_ring_clear) assume (idle && !i_stop && !i_slot_req && !i_rec_valid && !clear_prev_r);
      if (i_stop_rewind) assume (idle && idle_prev_r && stop_held_r && !i_ring_clear);
    end
  end

  // COPY BUFFER
  // A record is offered only for a taken slot.
  always_comb begin
    if (i_rst_n && i_rec_valid) assume (slot_open);
  end

  // SUBORDINATE
  fv_axi_wr_env #(
      .COUNT_OPEN(1'b0)
  ) u_env (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_aw_take(aw_valid && i_aw_ready),
      .i_w_end  (w_valid && i_w_ready && w_last),
      .i_w_ready(i_w_ready),
      .i_b_valid(i_b_valid),
      .i_w_open (w_open),
      .i_b_open (b_open),
      .o_init   ()
  );

  // INDUCTION INVARIANTS
  // The writer's registers are tied to the property model here, so that the proof
  // closes by induction. They are proved along with the properties.
  localparam int unsigned PAGE_BEATS = AXI_BOUNDARY / BEAT_BYTES;
  localparam int unsigned BEAT_CNT_W = $clog2(RING_BEATS + 1);
  localparam int unsigned PEND_W = $clog2(MAX_BURSTS + 2) + 1;

  typedef logic [BEAT_CNT_W-1:0] beat_cnt_t;

  function automatic addr_t slot_addr(input addr_t base, input index_t index);
    return base + addr_t'(index) * addr_t'(RING_REC_BYTES);
  endfunction

  function automatic beat_cnt_t first_beats_at(input addr_t addr);
    logic [8:0] to_boundary;
    to_boundary = 9'(PAGE_BEATS) - {1'b0, addr[11:4]};
    return (to_boundary < 9'(RING_BEATS)) ? BEAT_CNT_W'(to_boundary) : BEAT_CNT_W'(RING_BEATS);
  endfunction

  function automatic index_t index_after(input index_t index, input index_t size);
    return (index + index_t'(1) == size) ? '0 : index + index_t'(1);
  endfunction

  function automatic logic [16:0] ring_gap(input index_t a, input index_t b, input index_t size);
    return (a >= b) ? 17'(a - b) : 17'(a) + 17'(size) - 17'(b);
  endfunction

  typedef logic [PEND_W-1:0] pend_t;

  function automatic index_t index_before(input index_t index, input index_t back,
                                          input index_t size);
    return (index >= back) ? index - back : index + size - back;
  endfunction

  // Bursts of a record whose address was taken, and its first burst's beats.
  function automatic logic [1:0] aw_done(input logic two, input logic newest);
    if (newest && u_writer.aw_valid_r) return u_writer.aw_second_r ? 2'd1 : 2'd0;
    return two ? 2'd2 : 2'd1;
  endfunction

  addr_t first_addr;  // address of the record whose first burst is on AW
  beat_cnt_t first_beats;
  addr_t next_rec_addr;
  logic first_on_aw;
  logic second_on_aw;
  logic [2:0] resp_count;
  logic [2:0] resp_ones;
  logic [2:0] ones_ahead;  // records ending among the responses before the chosen one
  logic resp_at[MAX_BURSTS];
  logic [1:0] plan_count;
  logic [1:0] plan_at;
  beat_cnt_t plan_beats[2];
  logic plan_two[2];
  index_t plan_slot[2];
  logic [1:0] head_aw;
  logic [1:0] tail_aw;
  logic head_w_done;
  pend_t w_open_bursts;
  pend_t b_open_bursts;
  logic mine_head;
  logic mine_tail;

  beat_cnt_t mine_beats;
  addr_t last_addr;  // address of the record whose first burst went last
  beat_cnt_t last_beats;

  assign first_addr = slot_addr(i_ring_base, u_props.write_r);
  assign last_addr = slot_addr(
      i_ring_base, index_before(u_props.write_r, index_t'(1), i_ring_size)
  );
  assign last_beats = first_beats_at(last_addr);
  assign mine_beats = first_beats_at(slot_addr(i_ring_base, u_props.slot_r));
  assign first_beats = first_beats_at(first_addr);
  assign next_rec_addr = slot_addr(i_ring_base, u_writer.write_index_r);
  assign first_on_aw = u_writer.aw_valid_r && !u_writer.aw_second_r;
  assign second_on_aw = u_writer.aw_valid_r && u_writer.aw_second_r;
  assign resp_count = 3'(u_writer.u_resp.count_r);
  assign plan_count = 2'(u_writer.u_plan.count_r);
  assign w_open_bursts = u_props.aw_count_r - u_props.w_count_r;
  assign b_open_bursts = u_props.aw_count_r - u_props.b_count_r;

  always_comb begin
    resp_ones  = '0;
    ones_ahead = '0;
    for (int k = 0; k < MAX_BURSTS; k++) begin
      resp_at[k] = u_writer.u_resp.g_flops.mem[(int'(u_writer.u_resp.g_flops.rd_ptr_r) + k) % MAX_BURSTS];
      if (k < int'(resp_count)) resp_ones += 3'(resp_at[k]);
      if (k < int'(u_props.b_ahead_r)) ones_ahead += 3'(resp_at[k]);
    end
    for (int k = 0; k < 2; k++) begin
      plan_at = 2'((int'(u_writer.u_plan.g_flops.rd_ptr_r) + k) % 2);
      {plan_beats[k], plan_two[k]} = u_writer.u_plan.g_flops.mem[plan_at];
      plan_slot[k] =
          index_before(u_writer.write_index_r, index_t'(plan_count) - index_t'(k), i_ring_size);
    end
    head_aw = aw_done(plan_two[0], plan_count == 2'd1);
    tail_aw = aw_done(plan_two[1], 1'b1);
    head_w_done = plan_two[0] && (u_writer.w_index_r >= plan_beats[0]);
    mine_head = u_props.follow_r && u_props.w_wait_r && (plan_count != '0) &&
        (u_props.slot_r == plan_slot[0]);
    mine_tail = u_props.follow_r && u_props.w_wait_r && (plan_count == 2'd2) &&
        (u_props.slot_r == plan_slot[1]);
  end

  // A new ring may arrive in the clock of its clear, so that clock is left out.
  always_comb begin
    if (i_rst_n && !i_ring_clear) begin
      // indices and offsets
      assert (u_writer.issued_r < i_ring_size);
      assert (u_writer.visible_r < i_ring_size);
      assert (u_writer.write_index_r < i_ring_size);
      assert (u_props.write_r < i_ring_size);
      assert (u_writer.write_offset_r == 24'(u_writer.write_index_r * RING_REC_BYTES));
      assert (u_writer.visible_offset_r == 24'(u_writer.visible_r * RING_REC_BYTES));

      // next record address
      assert (u_writer.addr_age_r <= 2);
      if (u_writer.addr_age_r >= 1)
        assert (u_writer.low_r == 25'(i_ring_base[23:0]) + 25'(u_writer.write_offset_r));
      if (u_writer.addr_age_r == 2) begin
        assert (u_writer.rec_addr_r == next_rec_addr);
        assert (u_writer.first_beats_r == first_beats_at(next_rec_addr));
      end

      // record on AW
      if (first_on_aw) begin
        assert (u_writer.write_index_r == index_after(u_props.write_r, i_ring_size));
        assert (u_writer.aw_addr_r == first_addr);
        assert (u_writer.aw_len_r == AXI_LEN_W'(first_beats - 1'b1));
        assert (u_writer.two_bursts_r == (first_beats != BEAT_CNT_W'(RING_BEATS)));
        assert (u_writer.next_page_r == first_addr[39:12] + 1'b1);
        assert (u_writer.second_len_r == AXI_LEN_W'(RING_BEATS) - AXI_LEN_W'(first_beats) - 1'b1);
        assert (u_props.rec_left_r == '0);
        assert (u_props.taken_r == 17'd1);
      end else begin
        assert (u_writer.write_index_r == u_props.write_r);
        assert (u_props.taken_r == '0);
      end
      if (second_on_aw) begin
        assert (u_writer.two_bursts_r);
        assert (u_writer.next_page_r == last_addr[39:12] + 1'b1);
        assert (u_writer.aw_addr_r == {u_writer.next_page_r, 12'h000});
        assert (u_writer.aw_len_r == u_writer.second_len_r);
        assert (int'(u_writer.second_len_r) + int'(last_beats) + 1 == RING_BEATS);
        assert (last_beats != BEAT_CNT_W'(RING_BEATS));
        assert (u_props.next_addr_r == u_writer.aw_addr_r);
        assert (int'(u_props.rec_left_r) == int'(u_writer.aw_len_r) + 1);
      end else if (!first_on_aw) begin
        assert (u_props.rec_left_r == '0);
      end
      if (!u_props.jump_r)
        assert (u_props.slots == ring_gap(u_writer.issued_r, u_writer.write_index_r, i_ring_size));
      assert (ring_gap(
          u_writer.issued_r, u_writer.visible_r, i_ring_size
      ) == ring_gap(
          u_writer.issued_r, u_writer.write_index_r, i_ring_size
      ) + ring_gap(
          u_writer.write_index_r, u_props.write_r, i_ring_size
      ) + ring_gap(
          u_props.write_r, u_writer.visible_r, i_ring_size
      ));

      // records on W
      assert (u_writer.u_plan.count_r <= 2);
      assert (u_writer.u_plan.g_flops.wr_ptr_r ==
              1'((int'(u_writer.u_plan.g_flops.rd_ptr_r) + int'(plan_count)) % 2));
      assert (!u_writer.aw_valid_r || (plan_count != '0));
      assert ((plan_count != '0) || (u_writer.w_index_r == '0));
      assert (u_writer.w_index_r < BEAT_CNT_W'(RING_BEATS));
      for (int k = 0; k < 2; k++) begin
        if (k < int'(plan_count)) begin
          assert (plan_beats[k] == first_beats_at(slot_addr(i_ring_base, plan_slot[k])));
          assert (plan_two[k] == (plan_beats[k] != BEAT_CNT_W'(RING_BEATS)));
        end
      end
      if (plan_count == 2'd1) begin
        assert (w_open_bursts == pend_t'(head_aw) - pend_t'(head_w_done));
        if (u_writer.aw_valid_r && !u_writer.aw_second_r) assert (u_writer.w_index_r == '0);
        if (second_on_aw) assert (u_writer.w_index_r <= plan_beats[0]);
      end
      if (plan_count == 2'd2) begin
        assert (w_open_bursts == pend_t'(head_aw) + pend_t'(tail_aw) - pend_t'(head_w_done));
      end
      if (plan_count == '0) assert (w_open_bursts == '0);

      // responses
      assert (u_writer.u_resp.count_r <= MAX_BURSTS);
      if (first_on_aw) assert (u_writer.u_resp.count_r <= MAX_BURSTS - 2);
      if (second_on_aw) assert (u_writer.u_resp.count_r <= MAX_BURSTS - 1);
      assert (u_writer.u_resp.g_flops.wr_ptr_r ==
              2'((int'(u_writer.u_resp.g_flops.rd_ptr_r) + int'(resp_count)) % MAX_BURSTS));
      assert (b_open_bursts == pend_t'(resp_count));
      assert (w_open_bursts <= b_open_bursts);
      for (int k = 0; k + 1 < MAX_BURSTS; k++) begin
        if ((k + 1 < int'(resp_count)) && !resp_at[k]) assert (resp_at[k+1]);
      end
      if (resp_count != '0) begin
        if (second_on_aw)
          assert (!resp_at[int'(resp_count)-1]);
          else assert (resp_at[int'(resp_count)-1]);
      end
      if (u_writer.record_error_r)
        assert (((resp_count != '0) && resp_at[0]) || ((resp_count == '0) && second_on_aw));
      if (!u_props.error_seen_r) begin
        assert (!u_writer.blocked_r && !u_writer.record_error_r);
        assert (ring_gap(
            u_props.write_r, u_writer.visible_r, i_ring_size
        ) == 17'(resp_ones) + 17'(second_on_aw));
      end else begin
        assert (u_writer.blocked_r || u_writer.record_error_r);
      end

      // chosen record
      if (u_props.follow_r) begin
        assert (u_props.slot_r < i_ring_size);
        assert (u_props.len_first_r == AXI_LEN_W'(mine_beats - 1'b1));
        assert (u_props.split_r == (mine_beats != BEAT_CNT_W'(RING_BEATS)));
        if (u_props.aw_second_wait_r) assert (u_props.w_wait_r);
        assert (!u_props.w_wait_r || mine_head || mine_tail);
        if (mine_tail) begin
          assert (u_props.w_ahead_r == pend_t'(head_aw) - pend_t'(head_w_done));
          assert (u_props.beats_r == '0);
          assert (!u_props.w_second_r);
          assert (u_props.split_r == plan_two[1]);
          assert (u_props.len_first_r == AXI_LEN_W'(plan_beats[1] - 1'b1));
        end
        if (mine_head) begin
          assert (u_props.w_ahead_r == '0);
          assert (u_props.w_second_r == head_w_done);
          assert (u_props.beats_r == 5'(head_w_done ? u_writer.w_index_r - plan_beats[0] :
                                        u_writer.w_index_r));
          assert (u_props.split_r == plan_two[0]);
          assert (u_props.len_first_r == AXI_LEN_W'(plan_beats[0] - 1'b1));
        end
        if (u_props.aw_second_wait_r) begin
          assert (second_on_aw);
          assert (u_props.split_r);
          assert (index_after(u_props.slot_r, i_ring_size) == u_props.write_r);
        end else if (u_props.split_r) begin
          assert (u_props.len_second_r == AXI_LEN_W'(RING_BEATS) - u_props.len_first_r - 2'd2);
        end
        assert (u_props.b_ahead_r < pend_t'(MAX_BURSTS));
        if (u_props.b_left_r == 2'd2) begin
          assert (u_props.split_r && u_props.ok_r);
          assert (int'(u_props.b_ahead_r) < int'(resp_count));
          assert (!resp_at[u_props.b_ahead_r]);
          if (u_props.aw_second_wait_r) begin
            assert (int'(u_props.b_ahead_r) + 1 == int'(resp_count));
          end else begin
            assert (int'(u_props.b_ahead_r) + 2 <= int'(resp_count));
            assert (resp_at[u_props.b_ahead_r+1'b1]);
          end
        end else if (!u_props.split_r) begin
          assert (u_props.b_left_r == 2'd1);
          assert (u_props.ok_r);
          assert (int'(u_props.b_ahead_r) < int'(resp_count));
          assert (resp_at[u_props.b_ahead_r]);
        end else begin
          assert (u_props.b_left_r == 2'd1);
          assert (u_props.b_ahead_r == '0);
          assert (u_writer.record_error_r == !u_props.ok_r);
          if (u_props.aw_second_wait_r)
            assert (resp_count == '0);
            else assert ((resp_count != '0) && resp_at[0]);
        end
        if ((u_props.b_ahead_r == '0) && (u_props.b_left_r != 2'd1 || !u_props.split_r))
          assert (!u_writer.record_error_r);
        if (u_props.b_ahead_r != '0) assert (resp_at[u_props.b_ahead_r-1'b1]);
        if (!u_props.ok_r) assert (u_props.error_seen_r);
        if (!u_props.error_seen_r)
          assert (ring_gap(u_props.slot_r, u_writer.visible_r, i_ring_size) == 17'(ones_ahead));
      end
    end
  end

endmodule
