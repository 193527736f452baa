// Query beats of a pass into 256-bit query store words, two PEs to a word.
module skr_match_qload
  import skr_match_pkg::*;
#(
    parameter int unsigned NUM_PE    = 64,
    parameter int unsigned NUM_SLOTS = 8
) (
    input  logic      i_clk,
    input  logic      i_rst_n,
    input  logic      i_flush,
    input  logic      i_load_start,
    // The loader needs only Q_p of the pass.
    /* verilator lint_off UNUSEDSIGNAL */
    input  pass_t     i_load_pass,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic      i_qbeat_valid,
    input  beat_t     i_qbeat_data,
    output store_wr_t o_store_wr,
    output logic      o_load_done
);

  localparam int unsigned PE_BITS = $clog2(NUM_PE);
  localparam logic [BEAT_INDEX_W-1:0] LAST_BEAT = BEAT_INDEX_W'(DESC_BEATS - 1);
  localparam logic [PE_BITS-1:0] LAST_PE = PE_BITS'(NUM_PE - 1);

  if (NUM_PE < 2 || NUM_PE > MAX_PE || (NUM_PE & (NUM_PE - 1)) != 0 || NUM_SLOTS < 1 ||
      NUM_SLOTS > MAX_SLOTS) begin : g_build_check
    $error("skr_match_qload: NUM_PE must be a power of two from 2 to 64, NUM_SLOTS from 1 to 8");
  end

  // POSITION
  // Queries arrive in order, so the PE and slot of the next beat are counters
  // rather than a division of the query index.
  logic [  BEAT_INDEX_W-1:0] beat_r;
  logic [       PE_BITS-1:0] pe_r;
  logic [        SLOT_W-1:0] slot_r;
  logic [PASS_QUERIES_W-1:0] queries_left_r;  // the current query included
  logic                      last_query;
  logic                      query_end;
  logic                      even;

  assign last_query = (queries_left_r == PASS_QUERIES_W'(1));
  assign query_end = i_qbeat_valid && (beat_r == LAST_BEAT);
  assign even = !pe_r[0];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      beat_r         <= '0;
      pe_r           <= '0;
      slot_r         <= '0;
      queries_left_r <= '0;
    end else if (i_load_start) begin
      beat_r         <= '0;
      pe_r           <= '0;
      slot_r         <= '0;
      queries_left_r <= i_load_pass.queries;
    end else if (i_qbeat_valid) begin
      beat_r <= beat_r + 1'b1;
      if (query_end) begin
        pe_r <= pe_r + 1'b1;
        if (pe_r == LAST_PE) slot_r <= slot_r + 1'b1;
        queries_left_r <= queries_left_r - 1'b1;
      end
    end
  end

  // PAIRING REGISTER
  // The macros have no write mask, so an even query's beats wait here for the odd
  // query's beats. An even last query is written at once with a zero partner.
  beat_t pair_r[DESC_BEATS];
  logic  hold;

  assign hold = i_qbeat_valid && even && !last_query;

  always_ff @(posedge i_clk) begin
    if (hold) pair_r[beat_r] <= i_qbeat_data;
  end

  // STORE WRITE
  logic                    wr_valid_r;
  logic [      PAIR_W-1:0] wr_pair_r;
  logic [STORE_ADDR_W-1:0] wr_addr_r;
  logic [STORE_WORD_W-1:0] wr_data_r;
  logic                    write;

  assign write = i_qbeat_valid && !hold;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) wr_valid_r <= 1'b0;
    else wr_valid_r <= write;
  end

  always_ff @(posedge i_clk) begin
    if (write) begin
      wr_pair_r <= PAIR_W'(pe_r >> 1);
      wr_addr_r <= {slot_r, beat_r};
      wr_data_r <= even ? {AXI_DATA_W'(0), i_qbeat_data} : {i_qbeat_data, pair_r[beat_r]};
    end
  end

  always_comb begin
    o_store_wr.valid = wr_valid_r;
    o_store_wr.pair  = wr_pair_r;
    o_store_wr.addr  = wr_addr_r;
    o_store_wr.data  = wr_data_r;
  end

  // LOAD DONE
  // Done follows the clock in which the pass's last word is on the output.
  logic last_wr_r;
  logic done_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      last_wr_r <= 1'b0;
      done_r    <= 1'b0;
    end else begin
      last_wr_r <= query_end && last_query;
      if (i_load_start) done_r <= 1'b0;
      else if (last_wr_r) done_r <= 1'b1;
    end
  end

  assign o_load_done = done_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  logic [DESC_BEATS-1:0] pair_valid_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush || i_load_start) begin
      pair_valid_r <= '0;
    end else if (i_qbeat_valid && !even) begin
      pair_valid_r[beat_r] <= 1'b0;
    end else if (hold) begin
      pair_valid_r[beat_r] <= 1'b1;
    end
  end

  a_partner_waiting :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_qbeat_valid && !even |-> pair_valid_r[beat_r])
  else $error("skr_match_qload: odd query beat without its even partner");

  a_beat_in_load :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_qbeat_valid |-> !i_load_start && (queries_left_r != '0))
  else $error("skr_match_qload: query beat outside a load");

  a_load_size :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_load_start |-> (i_load_pass.queries != '0) &&
          (i_load_pass.queries <= PASS_QUERIES_W'(NUM_PE * NUM_SLOTS)))
  else $error("skr_match_qload: pass size outside 1 to NUM_PE x NUM_SLOTS");

  a_load_after_done :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_load_start |-> (queries_left_r == '0))
  else $error("skr_match_qload: load started before the last one was complete");

  a_slot_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      wr_valid_r |-> (wr_addr_r >> BEAT_INDEX_W) < STORE_ADDR_W'(NUM_SLOTS))
  else $error("skr_match_qload: store word past the last slot");
`endif

endmodule
