// Candidate snapshot queue in a two-port RAM, with the head held at its read port.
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
    input  logic  i_cand_ready,
    output cand_t o_cand
);

  localparam int unsigned CAND_W = $bits(cand_t);
  localparam logic [COUNT_W-1:0] FULL_COUNT = COUNT_W'(DEPTH);
  localparam logic [COUNT_W-1:0] LOW_COUNT = COUNT_W'(DEPTH - ROOM);

  logic [COUNT_W-1:0] count_r;  // every entry, the head included
  logic [COUNT_W-1:0] count_nxt;
  logic [COUNT_W-1:0] stored_r;  // entries not yet read from the RAM
  logic [COUNT_W-1:0] stored_nxt;
  logic [ADDR_W-1:0] wr_ptr_r;
  logic [ADDR_W-1:0] rd_ptr_r;
  logic head_valid_r;
  logic head_valid_nxt;
  logic room_low_r;
  logic pop;
  logic rd_en;

  // HEAD
  // The RAM output holds the head, so a read is issued only when the head is empty or leaves.
  assign pop = head_valid_r && i_cand_ready;
  assign rd_en = (stored_r != '0) && (!head_valid_r || pop);
  assign head_valid_nxt = rd_en || (head_valid_r && !pop);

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
      head_valid_r <= 1'b0;
      room_low_r   <= 1'b0;
    end else begin
      count_r      <= count_nxt;
      stored_r     <= stored_nxt;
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
      .o_rd_data(o_cand),
      .i_wr_en  (i_push),
      .i_wr_addr(wr_ptr_r),
      .i_wr_data(i_cand)
  );

  assign o_space      = (count_r != FULL_COUNT);
  assign o_room_low   = room_low_r;
  assign o_empty      = (count_r == '0);
  assign o_cand_valid = head_valid_r;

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
      count_r == stored_r + COUNT_W'(head_valid_r))
  else $error("skr_cand_queue: occupancy mismatch");

  a_pointers :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
      ADDR_W'(wr_ptr_r - rd_ptr_r) == ADDR_W'(stored_r))
  else $error("skr_cand_queue: pointers disagree with occupancy");

  a_head_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
      o_cand_valid && !i_cand_ready && !i_flush |=> o_cand_valid && $stable(
      o_cand
  ))
  else $error("skr_cand_queue: head changed while waiting");

  a_room_low :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
      o_room_low == (count_r > LOW_COUNT))
  else $error("skr_cand_queue: freeze request disagrees with occupancy");
`endif

endmodule
