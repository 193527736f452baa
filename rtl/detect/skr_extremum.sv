// Strict-extremum and contrast tests of the six middle-level samples of a window.
module skr_extremum
  import skr_pkg::*;
  import skr_detect_pkg::*;
(
    input  logic                       i_clk,
    input  logic                       i_rst_n,
    input  logic                       i_flush,
    input  logic                       i_shift,
    input  dog_stack_t [TEST_COLS-1:0] i_window,       // columns m - 1 to m + 2
    input  logic       [NUM_LANES-1:0] i_test,         // centre pair may hold candidates
    input  dog_t                       i_contrast_hi,
    input  dog_t                       i_contrast_lo,
    output cand_mask_t                 o_qual,
    output col_mask_t  [NUM_CANDS-1:0] o_above,
    output col_mask_t  [NUM_CANDS-1:0] o_below
);

  cand_mask_t qual_nxt;
  cand_mask_t qual_r;
  col_mask_t [NUM_CANDS-1:0] above_nxt;
  col_mask_t [NUM_CANDS-1:0] above_r;
  col_mask_t [NUM_CANDS-1:0] below_nxt;
  col_mask_t [NUM_CANDS-1:0] below_r;

  // COMPARATOR ARRAY
  // Each flag covers one neighbour column, so the 26-way AND finishes a stage later.
  always_comb begin
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      for (int mid = 0; mid < MID_LEVELS; mid++) begin
        automatic int   cand = lane * MID_LEVELS + mid;
        automatic dog_t centre = i_window[lane+1][mid+1][CENTRE_ROW];

        qual_nxt[cand] = i_test[lane] && ((centre > i_contrast_hi) || (centre < i_contrast_lo));

        for (int dx = 0; dx < NEIGHBOUR_COLS; dx++) begin
          above_nxt[cand][dx] = 1'b1;
          below_nxt[cand][dx] = 1'b1;
          for (int dk = 0; dk < 3; dk++) begin
            for (int dy = 0; dy < 3; dy++) begin
              if (!(dx == 1 && dk == 1 && dy == 1)) begin
                automatic dog_t neighbour = i_window[lane+dx][mid+dk][CENTRE_ROW-1+dy];
                above_nxt[cand][dx] &= (centre > neighbour);
                below_nxt[cand][dx] &= (centre < neighbour);
              end
            end
          end
        end
      end
    end
  end

  // RESULT REGISTERS
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) qual_r <= '0;
    else if (i_shift) qual_r <= qual_nxt;
  end

  always_ff @(posedge i_clk) begin
    if (i_shift) begin
      above_r <= above_nxt;
      below_r <= below_nxt;
    end
  end

  assign o_qual  = qual_r;
  assign o_above = above_r;
  assign o_below = below_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  a_thresholds_ordered :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
      i_contrast_lo <= i_contrast_hi)
  else $error("skr_extremum: contrast thresholds out of order");

  a_qual_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush) !$isunknown(qual_r))
  else $error("skr_extremum: unknown qualifier");

  for (genvar cand = 0; cand < NUM_CANDS; cand++) begin : g_check
    a_not_both :
    assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
        qual_r[cand] |-> !((&above_r[cand]) && (&below_r[cand])))
    else $error("skr_extremum: sample flagged as maximum and minimum");
  end
`endif

endmodule
