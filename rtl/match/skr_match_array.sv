// PE array: broadcast tree, query store, PEs and the drain chain with its queue.
module skr_match_array
  import skr_match_pkg::*;
#(
    parameter int unsigned NUM_PE    = 64,
    parameter int unsigned NUM_SLOTS = 8
) (
    input  logic      i_clk,
    input  logic      i_rst_n,
    input  logic      i_flush,
    input  bcast_t    i_bcast,
    input  store_wr_t i_store_wr,
    output logic      o_drain_valid,
    output drain_t    o_drain,
    input  logic      i_drain_ready,
    output logic      o_drain_taken
);

  localparam int unsigned GROUP_SIZE = 8;
  localparam int unsigned GROUP_PE = (NUM_PE < GROUP_SIZE) ? NUM_PE : GROUP_SIZE;
  localparam int unsigned NUM_GROUPS = NUM_PE / GROUP_PE;
  localparam int unsigned CHAIN_LEFT_W = $clog2(NUM_PE + 1);
  localparam int unsigned GROUP_COUNT_W = $clog2(GROUP_PE + 1);

  // A chain command is applied two clocks after it is decided, through the
  // command register and the group register. In steady flow one result waits
  // in the queue and one in the output register beside the commands in
  // flight, so this depth lets the chain move in every clock.
  localparam int unsigned COMMAND_STAGES = 2;
  localparam int unsigned QUEUE_DEPTH = COMMAND_STAGES + 3;
  localparam int unsigned QUEUE_COUNT_W = $clog2(QUEUE_DEPTH + 1);
  localparam int unsigned DRAIN_W = $bits(drain_t);

  bcast_t bcast_r;
  store_wr_t store_wr_r;

  bcast_t group_bcast[NUM_GROUPS+1];
  store_wr_t group_store_wr[NUM_GROUPS+1];
  logic [NUM_GROUPS-1:0] group_done;
  logic [NUM_GROUPS:0] group_chain_valid;
  drain_t group_chain[NUM_GROUPS+1];
  logic unused_tail;

  logic [ROWS_W-1:0] pass_rows_r;
  logic [PASS_QUERIES_W-1:0] pass_queries_r;
  logic pass_done_r;

  logic [ROWS_W-1:0] rows_left_r;  // rows of the finished pass not yet copied
  logic [SLOT_W-1:0] row_r;
  logic [PASS_QUERIES_W-1:0] remaining_r;  // results of the pass from row_r on
  logic [CHAIN_LEFT_W-1:0] chain_left_r;  // commands that empty the chain
  logic [PE_W:0] row_count;
  logic room;
  logic issue_copy;
  logic issue_shift;

  // Commands to each group
  logic [NUM_GROUPS-1:0] shift_r;
  logic [NUM_GROUPS-1:0] copy_r;
  logic [SLOT_W-1:0] copy_row_r[NUM_GROUPS];
  logic [GROUP_COUNT_W-1:0] copy_count_r[NUM_GROUPS];
  logic [NUM_GROUPS-1:0] copy_last_r;
  logic copy_last_row_r;
  logic apply_r;  // a command reaches the chain in this clock
  logic apply_copy_r;
  logic apply_last_row_r;
  logic taken_r;

  logic push;
  logic queue_empty;
  logic queue_full;
  logic [QUEUE_COUNT_W-1:0] queue_count;
  logic [DRAIN_W-1:0] queue_data;
  logic out_load;
  logic out_valid_r;
  drain_t out_r;

  // ROOT REGISTER
  always_ff @(posedge i_clk) begin
    bcast_r    <= i_bcast;
    store_wr_r <= i_store_wr;
    if (!i_rst_n || i_flush) begin
      bcast_r.valid    <= 1'b0;
      store_wr_r.valid <= 1'b0;
    end
  end

  // GROUPS
  // The broadcast and the store writes run from group to group. Each group
  // finishes a pass a clock after the group before it. The chain commands
  // reach every group in the same clock.
  assign group_bcast[0] = bcast_r;
  assign group_store_wr[0] = store_wr_r;
  assign group_chain_valid[NUM_GROUPS] = 1'b0;
  assign group_chain[NUM_GROUPS] = '0;

  for (genvar group = 0; group < NUM_GROUPS; group++) begin : g_group
    skr_match_group #(
        .NUM_PE   (GROUP_PE),
        .FIRST_PE (group * GROUP_PE),
        .NUM_SLOTS(NUM_SLOTS)
    ) u_group (
        .i_clk        (i_clk),
        .i_rst_n      (i_rst_n),
        .i_flush      (i_flush),
        .i_bcast      (group_bcast[group]),
        .i_store_wr   (group_store_wr[group]),
        .o_bcast      (group_bcast[group+1]),
        .o_store_wr   (group_store_wr[group+1]),
        .o_done       (group_done[group]),
        .i_shift      (shift_r[group]),
        .i_copy       (copy_r[group]),
        .i_copy_row   (copy_row_r[group]),
        .i_copy_count (copy_count_r[group]),
        .i_copy_last  (copy_last_r[group]),
        .i_chain_valid(group_chain_valid[group+1]),
        .i_chain      (group_chain[group+1]),
        .o_chain_valid(group_chain_valid[group]),
        .o_chain      (group_chain[group])
    );
  end

  assign unused_tail = ^{group_bcast[NUM_GROUPS], group_store_wr[NUM_GROUPS]};

  // PASS
  always_ff @(posedge i_clk) begin
    if (bcast_r.valid && bcast_r.last) begin
      pass_rows_r    <= bcast_r.rows;
      pass_queries_r <= bcast_r.queries;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) pass_done_r <= 1'b0;
    else pass_done_r <= group_done[NUM_GROUPS-1];
  end

  // DRAIN CONTROL
  // A command is issued only while the queue has room for every result that
  // the commands in flight and this one can push. A copy also pushes the
  // result at the chain's head, so it follows the previous row at once.
  assign room = 32'(queue_count) + 32'(out_valid_r) + 32'(shift_r[0] || copy_r[0]) + 32'(apply_r) <
      QUEUE_DEPTH;
  assign issue_copy = (rows_left_r != '0) && (chain_left_r <= CHAIN_LEFT_W'(1)) && room;
  assign issue_shift = !issue_copy && (chain_left_r != '0) && room;
  assign row_count = (remaining_r >= PASS_QUERIES_W'(NUM_PE)) ? (PE_W + 1)'(NUM_PE) :
      (PE_W + 1)'(remaining_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      rows_left_r  <= '0;
      row_r        <= '0;
      remaining_r  <= '0;
      chain_left_r <= '0;
    end else begin
      if (pass_done_r) begin
        rows_left_r <= pass_rows_r;
        row_r       <= '0;
        remaining_r <= pass_queries_r;
      end else if (issue_copy) begin
        rows_left_r <= rows_left_r - 1'b1;
        row_r       <= row_r + 1'b1;
        remaining_r <= remaining_r - PASS_QUERIES_W'(NUM_PE);
      end
      if (issue_copy) chain_left_r <= CHAIN_LEFT_W'(NUM_PE);
      else if (issue_shift) chain_left_r <= chain_left_r - 1'b1;
    end
  end

  // A group shifts only while entries are still to pass through it, and
  // copies only a row that holds results for it. It is empty otherwise, and
  // its registers then hold still.
  for (genvar group = 0; group < NUM_GROUPS; group++) begin : g_command
    localparam int unsigned FIRST = group * GROUP_PE;

    always_ff @(posedge i_clk) begin
      if (!i_rst_n || i_flush) begin
        shift_r[group] <= 1'b0;
        copy_r[group]  <= 1'b0;
      end else begin
        shift_r[group] <= issue_shift && (32'(chain_left_r) > FIRST);
        copy_r[group]  <= issue_copy && (32'(row_count) > FIRST);
      end
    end

    always_ff @(posedge i_clk) begin
      if (issue_copy && 32'(row_count) > FIRST) begin
        copy_row_r[group] <= row_r;
        copy_count_r[group] <= (32'(row_count) >= FIRST + GROUP_PE) ? GROUP_COUNT_W'(GROUP_PE) :
            GROUP_COUNT_W'(32'(row_count) - FIRST);
        copy_last_r[group] <= (rows_left_r == ROWS_W'(1)) && (32'(row_count) <= FIRST + GROUP_PE);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (issue_copy) copy_last_row_r <= (rows_left_r == ROWS_W'(1));
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      apply_r          <= 1'b0;
      apply_copy_r     <= 1'b0;
      apply_last_row_r <= 1'b0;
      taken_r          <= 1'b0;
    end else begin
      apply_r          <= shift_r[0] || copy_r[0];
      apply_copy_r     <= copy_r[0];
      apply_last_row_r <= copy_r[0] && copy_last_row_r;
      taken_r          <= apply_last_row_r;
    end
  end

  assign o_drain_taken = taken_r;

  // QUEUE AND OUTPUT
  assign push = apply_r && group_chain_valid[0];

  skr_fifo #(
      .DEPTH(QUEUE_DEPTH),
      .WIDTH(DRAIN_W)
  ) u_queue (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_flush(i_flush),
      .i_push (push),
      .i_data (group_chain[0]),
      .o_full (queue_full),
      .i_pop  (out_load),
      .o_data (queue_data),
      .o_empty(queue_empty),
      .o_count(queue_count)
  );

  assign out_load = !queue_empty && (!out_valid_r || i_drain_ready);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) out_valid_r <= 1'b0;
    else out_valid_r <= out_load || (out_valid_r && !i_drain_ready);
  end

  always_ff @(posedge i_clk) begin
    if (out_load) out_r <= drain_t'(queue_data);
  end

  assign o_drain_valid = out_valid_r;
  assign o_drain = out_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  initial begin
    assert (NUM_PE >= 2 && NUM_PE <= MAX_PE && (NUM_PE & (NUM_PE - 1)) == 0)
    else $error("skr_match_array: NUM_PE must be a power of two from 2 to %0d", MAX_PE);
    assert (NUM_SLOTS >= 1 && NUM_SLOTS <= MAX_SLOTS)
    else $error("skr_match_array: NUM_SLOTS must be 1 to %0d", MAX_SLOTS);
  end

  logic pass_final_r;  // every update of the pass is applied and no beat has followed

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) pass_final_r <= 1'b0;
    else if (pass_done_r) pass_final_r <= 1'b1;
    else if (bcast_r.valid) pass_final_r <= 1'b0;
  end

  a_write_apart_from_beat :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(i_bcast.valid && i_store_wr.valid))
  else $error("skr_match_array: store write and broadcast beat in one clock");

  a_beat_fields :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_bcast.valid |->
      i_bcast.rows >= ROWS_W'(1) && 32'(i_bcast.rows) <= NUM_SLOTS && ROWS_W'(i_bcast.slot) < i_bcast.rows &&
      32'(i_bcast.queries) > (32'(i_bcast.rows) - 1) * NUM_PE &&
      32'(i_bcast.queries) <= 32'(i_bcast.rows) * NUM_PE)
  else $error("skr_match_array: broadcast slot, rows or queries out of range");

  a_write_fields :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_store_wr.valid |->
      32'(i_store_wr.pair) < NUM_PE / 2 && 32'(i_store_wr.addr) < NUM_SLOTS * DESC_BEATS)
  else
    $error("skr_match_array: store write to pair %0d word %0d", i_store_wr.pair, i_store_wr.addr);

  a_queue_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      32'(queue_count) + 32'(out_valid_r) + 32'(shift_r[0] || copy_r[0]) + 32'(apply_r) <= QUEUE_DEPTH)
  else $error("skr_match_array: drain queue may overflow");

  a_queue_never_full_on_push :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) push |-> !queue_full)
  else $error("skr_match_array: drain queue overflow");

  for (genvar group = 1; group < NUM_GROUPS; group++) begin : g_done_in_turn
    a_done_in_turn :
    assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush) group_done[group] |-> $past(
        group_done[group-1]
    ))
    else $error("skr_match_array: group %0d finished the pass out of turn", group);
  end

  a_done_with_rows_copied :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) pass_done_r |-> rows_left_r == '0)
  else $error("skr_match_array: pass finished before the last one was copied");

  a_copy_after_last_update :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) issue_copy |-> pass_final_r)
  else $error("skr_match_array: slot row copied before the pass's last update");

  a_beat_after_taken :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      bcast_r.valid |-> rows_left_r == '0 && !copy_r[0] && !apply_copy_r)
  else $error("skr_match_array: broadcast beat while slot rows wait for their copy");

  a_drain_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_drain_valid && !i_drain_ready && i_rst_n && !i_flush |=> o_drain_valid && $stable(
      o_drain
  ))
  else $error("skr_match_array: drained result changed before it was taken");
`endif

endmodule
