// Candidate snapshot queue in a two-port RAM, with its head in a register.
module skr_cand_queue
  import skr_pkg::*;
#(
    parameter  int unsigned DEPTH   = 64,
    parameter  int unsigned ROOM    = 8,                 // free entries kept for the freeze
    localparam int unsigned ADDR_W  = $clog2(DEPTH),
    localparam int unsigned COUNT_W = $clog2(DEPTH + 1)
) (
    input  logic  i_clk,
    input  logic  i_rst_n,
    input  logic  i_flush,
    input  logic  i_push,
    input  cand_t i_cand,
    output logic  o_space,       // a push is taken this clock
    output logic  o_room_low,    // fewer than ROOM entries free
    output logic  o_empty,
    output logic  o_cand_valid,
    input  logic  i_cand_ready,  // the head may pass in the next clock
    output cand_t o_cand
);

  localparam int unsigned CAND_W = $bits(cand_t);
  localparam logic [COUNT_W-1:0] FULL_COUNT = COUNT_W'(DEPTH);
  localparam logic [COUNT_W-1:0] LOW_COUNT = COUNT_W'(DEPTH - ROOM);

  logic [COUNT_W-1:0] count_r;  // every entry, the read one and the head included
  logic [COUNT_W-1:0] count_nxt;
  logic [COUNT_W-1:0] stored_r;  // entries not yet read from the RAM
  logic [COUNT_W-1:0] stored_nxt;
  logic [ADDR_W-1:0] wr_ptr_r;
  logic [ADDR_W-1:0] rd_ptr_r;
  logic ready_r;
  logic read_valid_r;  // the RAM output holds an entry that is not yet the head
  logic read_valid_nxt;
  logic head_valid_r;
  logic head_valid_nxt;
  logic room_low_r;
  logic pop;
  logic head_load;
  logic rd_en;
  logic [CAND_W-1:0] read_bits;
  cand_t head_r;

  // HEAD
  // The consumer's ready is registered here, so a pass and every decision below come
  // from registers, and the head leaves from a register. The RAM output holds the
  // next entry, which keeps one pass a clock.
  assign pop = head_valid_r && ready_r;
  assign head_load = read_valid_r && (!head_valid_r || pop);
  assign rd_en = (stored_r != '0) && (!read_valid_r || head_load);
  assign read_valid_nxt = rd_en || (read_valid_r && !head_load);
  assign head_valid_nxt = head_load || (head_valid_r && !pop);

  always_ff @(posedge i_clk) begin
    if (head_load) head_r <= cand_t'(read_bits);
  end

  // OCCUPANCY
  always_comb begin
    count_nxt  = count_r;
    stored_nxt = stored_r;
    if (i_push && !pop) count_nxt = count_r + 1'b1;
    if (!i_push && pop) count_nxt = count_r - 1'b1;
    if (i_push && !rd_en) stored_nxt = stored_r + 1'b1;
    if (!i_push && rd_en) stored_nxt = stored_r - 1'b1;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      count_r      <= '0;
      stored_r     <= '0;
      wr_ptr_r     <= '0;
      rd_ptr_r     <= '0;
      ready_r      <= 1'b0;
      read_valid_r <= 1'b0;
      head_valid_r <= 1'b0;
      room_low_r   <= 1'b0;
    end else begin
      count_r      <= count_nxt;
      stored_r     <= stored_nxt;
      ready_r      <= i_cand_ready;
      read_valid_r <= read_valid_nxt;
      head_valid_r <= head_valid_nxt;
      room_low_r   <= (count_nxt > LOW_COUNT);
      if (i_push) wr_ptr_r <= wr_ptr_r + 1'b1;
      if (rd_en) rd_ptr_r <= rd_ptr_r + 1'b1;
    end
  end

  // STORE
  skr_ram_1r1w #(
      .DEPTH(DEPTH),
      .WIDTH(CAND_W)
  ) u_ram (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_rd_en  (rd_en),
      .i_rd_addr(rd_ptr_r),
      .o_rd_data(read_bits),
      .i_wr_en  (i_push),
      .i_wr_addr(wr_ptr_r),
      .i_wr_data(i_cand)
  );

  assign o_space      = (count_r != FULL_COUNT);
  assign o_room_low   = room_low_r;
  assign o_empty      = (count_r == '0);
  assign o_cand_valid = head_valid_r;
  assign o_cand       = head_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  initial begin
    assert (DEPTH == 2 ** ADDR_W && ROOM < DEPTH)
    else $error("skr_cand_queue: DEPTH must be a power of two above ROOM");
  end

  a_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush) i_push |-> o_space)
  else $error("skr_cand_queue: push into a full queue");

  a_count_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush) count_r <= FULL_COUNT)
  else $error("skr_cand_queue: occupancy above depth");

  a_count_split :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
      count_r == stored_r + COUNT_W'(read_valid_r) + COUNT_W'(head_valid_r))
  else $error("skr_cand_queue: occupancy mismatch");

  a_pointers :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
      ADDR_W'(wr_ptr_r - rd_ptr_r) == ADDR_W'(stored_r))
  else $error("skr_cand_queue: pointers disagree with occupancy");

  a_head_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
      o_cand_valid && !pop && i_rst_n && !i_flush |=> o_cand_valid && $stable(
      o_cand
  ))
  else $error("skr_cand_queue: head changed while waiting");

  a_room_low :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
      o_room_low == (count_r > LOW_COUNT))
  else $error("skr_cand_queue: freeze request disagrees with occupancy");
`endif

endmodule
