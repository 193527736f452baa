// Processing element: sixteen byte lanes, the slot distance and the two nearest entries of every slot.
module skr_match_pe
  import skr_match_pkg::*;
#(
    parameter int unsigned NUM_SLOTS = 8
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_flush,

    // BEAT
    input logic  i_valid,
    input logic  i_start,  // beat 0 of a slot
    input logic  i_end,    // beat 7 of a slot
    input beat_t i_map,
    input beat_t i_query,

    // SLOT OF THE LAST END BEAT
    // Loaded with every end beat and held for at least eight clocks.
    input  entry_index_t              i_entry,
    input  logic         [SLOT_W-1:0] i_slot,
    input  logic                      i_first,
    input  logic                      i_last,
    output logic                      o_done,   // the pass's last update is applied

    // DRAIN CHAIN
    input  logic                i_shift,
    input  logic                i_copy,
    input  logic   [SLOT_W-1:0] i_copy_row,
    input  logic                i_copy_valid,
    input  logic                i_copy_last,
    input  logic                i_chain_valid,
    input  drain_t              i_chain,
    output logic                o_chain_valid,
    output drain_t              o_chain
);

  localparam int unsigned BYTE_W = 8;
  localparam int unsigned SQUARE_W = 2 * BYTE_W;
  localparam int unsigned QUAD_LANES = 4;
  localparam int unsigned QUADS = LANES / QUAD_LANES;
  localparam int unsigned QUAD_W = SQUARE_W + $clog2(QUAD_LANES);
  localparam int unsigned SLOT_INDEX_W = (NUM_SLOTS > 1) ? $clog2(NUM_SLOTS) : 1;
  localparam int unsigned LOW_W = 12;  // distance bits added up with each beat
  localparam int unsigned HIGH_W = DIST_W - LOW_W;

  // Flag stages of a beat: difference, square, sums of four.
  localparam int unsigned BEAT_STAGES = 3;
  // The slot update lands this many clocks after its end beat, after the
  // accumulator, the final add, the compare and the update itself. It must
  // stay below the eight clocks that the slot registers are held.
  localparam int unsigned UPDATE_DELAY = BEAT_STAGES + 4;

  localparam nn_t NN_EMPTY = '{
      best_index: '0,
      best_dist: DIST_EMPTY,
      second_index: '0,
      second_dist: DIST_EMPTY
  };

  logic [LANES-1:0][BYTE_W-1:0] diff_r;
  logic [LANES-1:0][SQUARE_W-1:0] square_r;
  logic [QUADS-1:0][QUAD_W-1:0] quad_r;
  logic [BEAT_STAGES-1:0] valid_r;
  logic [BEAT_STAGES-1:0] start_r;
  logic [BEAT_STAGES-1:0] end_r;

  // Slot distance as the sum of two words
  typedef struct packed {
    dist_t sum_word;
    dist_t carry_word;
  } redundant_t;

  redundant_t acc_nxt;
  redundant_t acc_r;
  logic [LOW_W:0] end_low_r;  // low bits of the slot distance, with their carry
  logic [HIGH_W-1:0] end_high_sum_r;
  logic [HIGH_W-1:0] end_high_carry_r;
  logic acc_end_r;  // the end_ registers hold a whole slot distance
  dist_t dist_r;
  logic dist_valid_r;
  logic below_best_r;  // dist_r is below the slot's best distance
  logic below_second_r;
  logic update_r;
  logic [NUM_SLOTS-1:0] update_slot_r;  // the slot written in this clock
  logic [SLOT_W-1:0] slot_r;
  logic first_r;
  logic done_r;

  nn_t nn_r[NUM_SLOTS];
  nn_t nn_cur_r;
  nn_t nn_nxt;

  logic chain_valid_r;
  drain_t chain_r;

  // LANES
  always_ff @(posedge i_clk) begin
    for (int lane = 0; lane < LANES; lane++) begin
      if (i_query[lane*BYTE_W+:BYTE_W] >= i_map[lane*BYTE_W+:BYTE_W]) begin
        diff_r[lane] <= i_query[lane*BYTE_W+:BYTE_W] - i_map[lane*BYTE_W+:BYTE_W];
      end else begin
        diff_r[lane] <= i_map[lane*BYTE_W+:BYTE_W] - i_query[lane*BYTE_W+:BYTE_W];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int lane = 0; lane < LANES; lane++) begin
      square_r[lane] <= diff_r[lane] * diff_r[lane];
    end
  end

  // ADDER TREE
  always_ff @(posedge i_clk) begin
    for (int quad = 0; quad < QUADS; quad++) begin
      quad_r[quad] <= QUAD_W'(square_r[QUAD_LANES*quad]) + QUAD_W'(square_r[QUAD_LANES*quad+1]) +
          QUAD_W'(square_r[QUAD_LANES*quad+2]) + QUAD_W'(square_r[QUAD_LANES*quad+3]);
    end
  end

  // BEAT FLAGS
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      valid_r       <= '0;
      acc_end_r     <= 1'b0;
      dist_valid_r  <= 1'b0;
      update_r      <= 1'b0;
      update_slot_r <= '0;
      done_r        <= 1'b0;
    end else begin
      valid_r      <= {valid_r[BEAT_STAGES-2:0], i_valid};
      acc_end_r    <= valid_r[BEAT_STAGES-1] && end_r[BEAT_STAGES-1];
      dist_valid_r <= acc_end_r;
      update_r     <= dist_valid_r;
      for (int slot = 0; slot < NUM_SLOTS; slot++) begin
        update_slot_r[slot] <= dist_valid_r && (32'(slot_r) == slot);
      end
      done_r <= update_r && i_last;
    end
  end

  always_ff @(posedge i_clk) begin
    start_r <= {start_r[BEAT_STAGES-2:0], i_start};
    end_r   <= {end_r[BEAT_STAGES-2:0], i_end};
  end

  // ACCUMULATOR
  // The four sums of a beat join the slot distance in carry-save form, four
  // levels of full adders. No carry leaves DIST_W bits, because any three
  // words that are compressed add up to at most the slot distance. The
  // accumulator clears itself with the end beat of a slot, so no clear lies
  // in front of the adders. The end beat's low bits are added up in the same
  // clock and its high bits in the next, so neither add spans the whole
  // distance.
  function automatic redundant_t compress(dist_t a, dist_t b, dist_t c);
    redundant_t result;
    result.sum_word   = a ^ b ^ c;
    result.carry_word = ((a & b) | (a & c) | (b & c)) << 1;
    return result;
  endfunction

  always_comb begin
    redundant_t first_three;
    redundant_t last_with_acc;
    redundant_t partial;
    first_three = compress(DIST_W'(quad_r[0]), DIST_W'(quad_r[1]), DIST_W'(quad_r[2]));
    last_with_acc = compress(DIST_W'(quad_r[3]), acc_r.sum_word, acc_r.carry_word);
    partial = compress(first_three.sum_word, first_three.carry_word, last_with_acc.sum_word);
    acc_nxt = compress(partial.sum_word, partial.carry_word, last_with_acc.carry_word);
  end

  // A slot that starts after a reset or a flush finds the accumulator cleared
  // in the clock before its first beat, since no beat is then ahead of it.
  always_ff @(posedge i_clk) begin
    if (valid_r[BEAT_STAGES-1]) acc_r <= end_r[BEAT_STAGES-1] ? '0 : acc_nxt;
    else if (valid_r[BEAT_STAGES-2] && start_r[BEAT_STAGES-2]) acc_r <= '0;
  end

  always_ff @(posedge i_clk) begin
    if (valid_r[BEAT_STAGES-1] && end_r[BEAT_STAGES-1]) begin
      end_low_r <= {1'b0, acc_nxt.sum_word[LOW_W-1:0]} + {1'b0, acc_nxt.carry_word[LOW_W-1:0]};
      end_high_sum_r <= acc_nxt.sum_word[DIST_W-1:LOW_W];
      end_high_carry_r <= acc_nxt.carry_word[DIST_W-1:LOW_W];
    end
    if (acc_end_r) begin
      dist_r <= {
        end_high_sum_r + end_high_carry_r + HIGH_W'(end_low_r[LOW_W]), end_low_r[LOW_W-1:0]
      };
    end
  end

  // NEAREST PAIRS
  // The slot's pairs are read ahead and compared with the distance a clock
  // before the update, when its write enable is decoded too, so the update
  // only selects. No update falls between the read and the write, since a
  // slot distance takes eight beats. The slot and first flag are copied from
  // the group's registers, which are steady by then.
  always_ff @(posedge i_clk) begin
    slot_r         <= i_slot;
    first_r        <= i_first;
    nn_cur_r       <= (32'(slot_r) < NUM_SLOTS) ? nn_r[SLOT_INDEX_W'(slot_r)] : NN_EMPTY;
    below_best_r   <= (dist_r < nn_cur_r.best_dist);
    below_second_r <= (dist_r < nn_cur_r.second_dist);
  end

  // Of equal distances the earlier entry keeps its place. The first entry of a
  // pass replaces whatever the slot held.
  always_comb begin
    nn_nxt = nn_cur_r;
    if (first_r) begin
      nn_nxt = NN_EMPTY;
      nn_nxt.best_index = i_entry;
      nn_nxt.best_dist = dist_r;
    end else if (below_best_r) begin
      nn_nxt.best_index   = i_entry;
      nn_nxt.best_dist    = dist_r;
      nn_nxt.second_index = nn_cur_r.best_index;
      nn_nxt.second_dist  = nn_cur_r.best_dist;
    end else if (below_second_r) begin
      nn_nxt.second_index = i_entry;
      nn_nxt.second_dist  = dist_r;
    end
  end

  always_ff @(posedge i_clk) begin
    for (int slot = 0; slot < NUM_SLOTS; slot++) begin
      if (update_slot_r[slot]) nn_r[slot] <= nn_nxt;
    end
  end

  assign o_done = done_r;

  // DRAIN CHAIN
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) chain_valid_r <= 1'b0;
    else if (i_copy) chain_valid_r <= i_copy_valid;
    else if (i_shift) chain_valid_r <= i_chain_valid;
  end

  always_ff @(posedge i_clk) begin
    if (i_copy) begin
      chain_r.nn   <= (32'(i_copy_row) < NUM_SLOTS) ? nn_r[SLOT_INDEX_W'(i_copy_row)] : NN_EMPTY;
      chain_r.last <= i_copy_last;
    end else if (i_shift) begin
      chain_r <= i_chain;
    end
  end

  assign o_chain_valid = chain_valid_r;
  assign o_chain = chain_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  initial begin
    assert (NUM_SLOTS >= 1 && NUM_SLOTS <= MAX_SLOTS)
    else $error("skr_match_pe: NUM_SLOTS must be 1 to %0d", MAX_SLOTS);
    assert (UPDATE_DELAY < DESC_BEATS)
    else $error("skr_match_pe: the slot update takes %0d clocks", UPDATE_DELAY);
  end

  logic end_in_flight;
  assign end_in_flight = |(valid_r & end_r) || acc_end_r || dist_valid_r || update_r;

  a_slot_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush) end_in_flight |-> $stable(
      {i_entry, i_slot, i_first, i_last}
  ))
  else $error("skr_match_pe: slot registers changed before the update");

  a_slot_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) dist_valid_r |-> 32'(slot_r) < NUM_SLOTS)
  else $error("skr_match_pe: update of slot %0d", slot_r);

  a_copy_row_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_copy |-> 32'(i_copy_row) < NUM_SLOTS)
  else $error("skr_match_pe: copy of row %0d", i_copy_row);

  a_shift_or_copy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(i_shift && i_copy))
  else $error("skr_match_pe: shift and copy in one clock");

  a_beats_in_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
      valid_r[BEAT_STAGES-1] && !start_r[BEAT_STAGES-1] |-> !acc_end_r)
  else $error("skr_match_pe: a slot continues past its end beat");

  a_slot_starts_clear :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
      valid_r[BEAT_STAGES-1] && start_r[BEAT_STAGES-1] |-> acc_r == '0)
  else $error("skr_match_pe: a slot starts on an accumulator that is not clear");

  // A PE whose slot row holds no query reads store words that were never
  // written, unknown in simulation, so these two skip unknown sums.
  a_distance_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush) dist_valid_r && !$isunknown(
      dist_r
  ) |-> dist_r < DIST_EMPTY)
  else $error("skr_match_pe: distance %0d out of range", dist_r);

  a_pairs_ordered :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush) update_r && !$isunknown(
      nn_nxt
  ) |-> nn_nxt.best_dist <= nn_nxt.second_dist)
  else $error("skr_match_pe: best pair above the second");
`endif

endmodule
