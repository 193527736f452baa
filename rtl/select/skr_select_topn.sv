// Strongest-N bookkeeping for the tiles of the tile row being filled.
module skr_select_topn
  import skr_pkg::*;
  import skr_select_pkg::*;
(
    input  logic                        i_clk,
    input  logic                        i_rst_n,
    input  budget_t                     i_budget,
    // query, one stage ahead of the update
    input  tile_idx_t                   i_query_tile,
    input  strength_t                   i_query_strength,
    output logic      [MAX_ENTRIES-1:0] o_query_stronger,
    // update
    input  logic                        i_update,
    input  tile_idx_t                   i_tile,
    input  strength_t                   i_strength,
    input  count_t                      i_count,
    input  logic      [MAX_ENTRIES-1:0] i_stronger,
    output logic                        o_full,
    output logic                        o_keep,
    output logic                        o_evict,
    output entry_t                      o_entry
);

  strength_t strength_r[STRIPE_TILES][MAX_ENTRIES];
  entry_t rank_r[STRIPE_TILES][MAX_ENTRIES];  // 0 is the strongest

  // QUERY
  // An existing entry wins a tie, because it was detected earlier.
  always_comb begin
    for (int unsigned entry = 0; entry < MAX_ENTRIES; entry++) begin
      o_query_stronger[entry] = (strength_r[i_query_tile][entry] >= i_query_strength);
    end
  end

  // DECISION
  logic   [MAX_ENTRIES-1:0] valid;
  logic   [MAX_ENTRIES-1:0] stronger;
  logic   [MAX_ENTRIES-1:0] weakest;
  entry_t                   weakest_entry;
  entry_t                   new_rank;
  entry_t                   last_rank;
  logic                     beats_weakest;

  assign last_rank = i_budget - 1'b1;

  always_comb begin
    weakest_entry = '0;
    new_rank = '0;
    for (int unsigned entry = 0; entry < MAX_ENTRIES; entry++) begin
      valid[entry] = (COUNT_W'(entry) < i_count);
      stronger[entry] = valid[entry] && i_stronger[entry];
      weakest[entry] = valid[entry] && (rank_r[i_tile][entry] == last_rank);
      if (weakest[entry]) weakest_entry = ENTRY_W'(entry);
      new_rank = new_rank + ENTRY_W'(stronger[entry]);
    end
  end

  assign beats_weakest = !(|(stronger & weakest));
  assign o_full = (i_count == COUNT_W'(i_budget));
  assign o_keep = !o_full || beats_weakest;
  assign o_evict = o_full && beats_weakest;
  assign o_entry = o_full ? weakest_entry : i_count[ENTRY_W-1:0];

  // UPDATE
  // Entries weaker than the new one move down a rank. The evicted entry is
  // overwritten, so its own step does not matter.
  always_ff @(posedge i_clk) begin
    if (i_update && o_keep) begin
      for (int unsigned entry = 0; entry < MAX_ENTRIES; entry++) begin
        if (ENTRY_W'(entry) == o_entry) begin
          strength_r[i_tile][entry] <= i_strength;
          rank_r[i_tile][entry] <= new_rank;
        end else if (valid[entry] && !stronger[entry]) begin
          rank_r[i_tile][entry] <= rank_r[i_tile][entry] + 1'b1;
        end
      end
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  a_count_within_budget :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_update |-> (i_budget != '0) && (i_count <= COUNT_W'(i_budget)))
  else $error("skr_select_topn: tile holds more than the budget");

  a_one_weakest :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_update && o_full |-> $onehot(weakest))
  else $error("skr_select_topn: no single weakest entry in a full tile");
`endif

endmodule
