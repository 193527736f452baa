// Group of up to eight PEs with their pair stores and the group's broadcast and chain registers.
module skr_match_group
  import skr_match_pkg::*;
#(
    parameter int unsigned NUM_PE    = 8,  // PEs of this group
    parameter int unsigned FIRST_PE  = 0,  // array index of the group's PE 0
    parameter int unsigned NUM_SLOTS = 8
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_flush,

    // BROADCAST TREE
    input  bcast_t    i_bcast,
    input  store_wr_t i_store_wr,
    output logic      o_done,      // the pass's last update is applied

    // DRAIN CHAIN
    input  logic                i_shift,
    input  logic                i_copy,
    input  logic   [SLOT_W-1:0] i_copy_row,
    input  logic   [    PE_W:0] i_copy_count,     // valid results of the row
    input  logic                i_copy_last_row,
    input  logic                i_chain_valid,    // from the next group
    input  drain_t              i_chain,
    output logic                o_chain_valid,    // head of the group
    output drain_t              o_chain
);

  localparam int unsigned NUM_PAIRS = NUM_PE / 2;
  localparam int unsigned FIRST_PAIR = FIRST_PE / 2;
  localparam int unsigned STORE_WORDS = NUM_SLOTS * DESC_BEATS;
  localparam int unsigned WORD_ADDR_W = $clog2(STORE_WORDS);

  // Broadcast and store write after the group register
  logic beat_valid_r;
  beat_t map_r;
  entry_index_t entry_r;
  logic [SLOT_W-1:0] slot_r;
  logic [BEAT_INDEX_W-1:0] beat_r;
  logic first_r;
  logic last_r;
  logic write_valid_r;
  logic [PAIR_W-1:0] write_pair_r;
  logic [WORD_ADDR_W-1:0] write_addr_r;
  logic [STORE_WORD_W-1:0] write_data_r;
  logic [WORD_ADDR_W-1:0] read_addr;

  // Map beat delayed to meet the read data
  logic read_valid_r;
  logic read_start_r;
  logic read_end_r;
  beat_t read_map_r;

  // Slot of the last end beat
  entry_index_t hold_entry_r;
  logic [SLOT_W-1:0] hold_slot_r;
  logic hold_first_r;
  logic hold_last_r;

  logic shift_r;
  logic copy_r;
  logic [SLOT_W-1:0] copy_row_r;
  logic [PE_W:0] copy_count_r;
  logic copy_last_row_r;

  beat_t query[NUM_PE];
  logic [NUM_PE-1:0] pe_done;
  logic done_r;
  logic [NUM_PE:0] chain_valid;
  drain_t chain[NUM_PE+1];

  logic unused_inputs;

  // GROUP REGISTER
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      beat_valid_r  <= 1'b0;
      write_valid_r <= 1'b0;
      shift_r       <= 1'b0;
      copy_r        <= 1'b0;
    end else begin
      beat_valid_r  <= i_bcast.valid;
      write_valid_r <= i_store_wr.valid;
      shift_r       <= i_shift;
      copy_r        <= i_copy;
    end
  end

  always_ff @(posedge i_clk) begin
    map_r           <= i_bcast.data;
    entry_r         <= i_bcast.entry;
    slot_r          <= i_bcast.slot;
    beat_r          <= i_bcast.beat;
    first_r         <= i_bcast.first;
    last_r          <= i_bcast.last;
    write_pair_r    <= i_store_wr.pair;
    write_addr_r    <= WORD_ADDR_W'(i_store_wr.addr);
    write_data_r    <= i_store_wr.data;
    copy_row_r      <= i_copy_row;
    copy_count_r    <= i_copy_count;
    copy_last_row_r <= i_copy_last_row;
  end

  assign unused_inputs = ^{i_bcast.rows, i_bcast.queries, i_store_wr.addr};

  // READ ALIGNMENT
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) read_valid_r <= 1'b0;
    else read_valid_r <= beat_valid_r;
  end

  always_ff @(posedge i_clk) begin
    read_map_r   <= map_r;
    read_start_r <= (beat_r == '0);
    read_end_r   <= (beat_r == BEAT_INDEX_W'(DESC_BEATS - 1));
  end

  always_ff @(posedge i_clk) begin
    if (beat_valid_r && beat_r == BEAT_INDEX_W'(DESC_BEATS - 1)) begin
      hold_entry_r <= entry_r;
      hold_slot_r  <= slot_r;
      hold_first_r <= first_r;
      hold_last_r  <= last_r;
    end
  end

  assign read_addr = WORD_ADDR_W'({slot_r, beat_r});

  // PAIR STORES
  for (genvar pair = 0; pair < NUM_PAIRS; pair++) begin : g_pair
    logic write_hit;
    logic [STORE_WORD_W-1:0] read_data;

    assign write_hit = write_valid_r && (write_pair_r == PAIR_W'(FIRST_PAIR + pair));

    skr_ram_sp #(
        .DEPTH(STORE_WORDS),
        .WIDTH(STORE_WORD_W)
    ) u_store (
        .i_clk  (i_clk),
        .i_rst_n(i_rst_n),
        .i_en   (beat_valid_r || write_hit),
        .i_we   (write_hit),
        .i_addr (write_hit ? write_addr_r : read_addr),
        .i_wdata(write_data_r),
        .o_rdata(read_data)
    );

    assign query[2*pair]   = read_data[AXI_DATA_W-1:0];
    assign query[2*pair+1] = read_data[STORE_WORD_W-1:AXI_DATA_W];
  end

  // PES
  assign chain_valid[NUM_PE] = i_chain_valid;
  assign chain[NUM_PE] = i_chain;

  for (genvar pe = 0; pe < NUM_PE; pe++) begin : g_pe
    logic copy_valid;
    logic copy_last;

    assign copy_valid = (FIRST_PE + pe) < 32'(copy_count_r);
    assign copy_last  = copy_last_row_r && (FIRST_PE + pe + 1 == 32'(copy_count_r));

    skr_match_pe #(
        .NUM_SLOTS(NUM_SLOTS)
    ) u_pe (
        .i_clk        (i_clk),
        .i_rst_n      (i_rst_n),
        .i_flush      (i_flush),
        .i_valid      (read_valid_r),
        .i_start      (read_start_r),
        .i_end        (read_end_r),
        .i_map        (read_map_r),
        .i_query      (query[pe]),
        .i_entry      (hold_entry_r),
        .i_slot       (hold_slot_r),
        .i_first      (hold_first_r),
        .i_last       (hold_last_r),
        .o_done       (pe_done[pe]),
        .i_shift      (shift_r),
        .i_copy       (copy_r),
        .i_copy_row   (copy_row_r),
        .i_copy_valid (copy_valid),
        .i_copy_last  (copy_last),
        .i_chain_valid(chain_valid[pe+1]),
        .i_chain      (chain[pe+1]),
        .o_chain_valid(chain_valid[pe]),
        .o_chain      (chain[pe])
    );
  end

  assign o_chain_valid = chain_valid[0];
  assign o_chain = chain[0];

  // PASS DONE
  // Every PE runs the same schedule, so their done pulses coincide.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) done_r <= 1'b0;
    else done_r <= &pe_done;
  end

  assign o_done = done_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  initial begin
    assert (NUM_PE >= 2 && NUM_PE <= 8 && NUM_PE % 2 == 0 && FIRST_PE % 2 == 0)
    else $error("skr_match_group: NUM_PE must be even, 2 to 8, from an even first PE");
  end

  a_write_apart_from_beat :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(beat_valid_r && write_valid_r))
  else $error("skr_match_group: store write and broadcast beat in one clock");

  a_done_together :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (pe_done == '0) || (&pe_done))
  else $error("skr_match_group: PEs finished the pass apart");

  a_slot_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) beat_valid_r |-> 32'(slot_r) < NUM_SLOTS)
  else $error("skr_match_group: beat for slot %0d", slot_r);
`endif

endmodule
