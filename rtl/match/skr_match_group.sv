// Group of up to eight PEs with their pair stores and the group's broadcast and chain registers.
module skr_match_group
  import skr_match_pkg::*;
#(
    parameter  int unsigned NUM_PE    = 8,                  // PEs of this group
    parameter  int unsigned FIRST_PE  = 0,                  // array index of the group's PE 0
    parameter  int unsigned NUM_SLOTS = 8,
    localparam int unsigned COUNT_W   = $clog2(NUM_PE + 1)
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_flush,

    // BROADCAST CHAIN
    input  bcast_t    i_bcast,
    input  store_wr_t i_store_wr,
    output bcast_t    o_bcast,     // to the next group, a clock later
    output store_wr_t o_store_wr,
    output logic      o_done,      // the pass's last update is applied here

    // DRAIN CHAIN
    input  logic                 i_shift,
    input  logic                 i_copy,
    input  logic   [ SLOT_W-1:0] i_copy_row,
    input  logic   [COUNT_W-1:0] i_copy_count,   // valid results of the row in this group
    input  logic                 i_copy_last,    // the pass's last result is in this group
    input  logic                 i_chain_valid,  // from the next group
    input  drain_t               i_chain,
    output logic                 o_chain_valid,  // head of the group
    output drain_t               o_chain
);

  localparam int unsigned NUM_PAIRS = NUM_PE / 2;
  localparam int unsigned FIRST_PAIR = FIRST_PE / 2;
  localparam int unsigned STORE_WORDS = NUM_SLOTS * DESC_BEATS;
  localparam int unsigned WORD_ADDR_W = $clog2(STORE_WORDS);
  localparam logic [BEAT_INDEX_W-1:0] LAST_BEAT = BEAT_INDEX_W'(DESC_BEATS - 1);

  bcast_t bcast_r;
  store_wr_t store_wr_r;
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
  logic [COUNT_W-1:0] copy_count_r;
  logic copy_last_r;

  beat_t query[NUM_PE];
  logic [NUM_PE-1:0] pe_done;
  logic done_r;
  logic [NUM_PE:0] chain_valid;
  drain_t chain[NUM_PE+1];

  // GROUP REGISTER
  // Each group takes the broadcast and the store writes from the group before
  // it, so that every group holds a different clock of the stream and no
  // register serves two groups.
  always_ff @(posedge i_clk) begin
    bcast_r    <= i_bcast;
    store_wr_r <= i_store_wr;
    if (!i_rst_n || i_flush) begin
      bcast_r.valid    <= 1'b0;
      store_wr_r.valid <= 1'b0;
    end
  end

  assign o_bcast = bcast_r;
  assign o_store_wr = store_wr_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      shift_r <= 1'b0;
      copy_r  <= 1'b0;
    end else begin
      shift_r <= i_shift;
      copy_r  <= i_copy;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_copy) begin
      copy_row_r   <= i_copy_row;
      copy_count_r <= i_copy_count;
      copy_last_r  <= i_copy_last;
    end
  end

  // READ ALIGNMENT
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) read_valid_r <= 1'b0;
    else read_valid_r <= bcast_r.valid;
  end

  always_ff @(posedge i_clk) begin
    read_map_r   <= bcast_r.data;
    read_start_r <= (bcast_r.beat == '0);
    read_end_r   <= (bcast_r.beat == LAST_BEAT);
  end

  always_ff @(posedge i_clk) begin
    if (bcast_r.valid && bcast_r.beat == LAST_BEAT) begin
      hold_entry_r <= bcast_r.entry;
      hold_slot_r  <= bcast_r.slot;
      hold_first_r <= bcast_r.first;
      hold_last_r  <= bcast_r.last;
    end
  end

  assign read_addr = WORD_ADDR_W'({bcast_r.slot, bcast_r.beat});

  // PAIR STORES
  for (genvar pair = 0; pair < NUM_PAIRS; pair++) begin : g_pair
    logic write_hit;
    logic [STORE_WORD_W-1:0] read_data;

    assign write_hit = store_wr_r.valid && (store_wr_r.pair == PAIR_W'(FIRST_PAIR + pair));

    skr_ram_sp #(
        .DEPTH(STORE_WORDS),
        .WIDTH(STORE_WORD_W)
    ) u_store (
        .i_clk  (i_clk),
        .i_rst_n(i_rst_n),
        .i_en   (bcast_r.valid || write_hit),
        .i_we   (write_hit),
        .i_addr (write_hit ? WORD_ADDR_W'(store_wr_r.addr) : read_addr),
        .i_wdata(store_wr_r.data),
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

    assign copy_valid = pe < 32'(copy_count_r);
    assign copy_last  = copy_last_r && (pe + 1 == 32'(copy_count_r));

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
  // The PEs of a group see the same clock of the stream, so their done pulses
  // coincide.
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
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(bcast_r.valid && store_wr_r.valid))
  else $error("skr_match_group: store write and broadcast beat in one clock");

  a_done_together :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (pe_done == '0) || (&pe_done))
  else $error("skr_match_group: PEs finished the pass apart");

  a_slot_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) bcast_r.valid |-> 32'(bcast_r.slot) < NUM_SLOTS)
  else $error("skr_match_group: beat for slot %0d", bcast_r.slot);

  a_copy_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      copy_r |-> 32'(copy_count_r) <= NUM_PE && (!copy_last_r || copy_count_r != '0))
  else $error("skr_match_group: copy of %0d results", copy_count_r);
`endif

endmodule
