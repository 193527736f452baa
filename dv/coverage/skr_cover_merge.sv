// Cover points of the record merge, as the top-level tests observe them.
module skr_cover_merge (
    input logic i_clk,
    input logic i_stage_overflow,
    input logic i_ring_full_in_merge,
    input logic i_stop_in_staging,
    input logic i_stop_in_merge
);

  c_stage_overflow :
  cover property (@(posedge i_clk) i_stage_overflow);
  c_ring_full_in_merge :
  cover property (@(posedge i_clk) i_ring_full_in_merge);
  c_stop_in_staging :
  cover property (@(posedge i_clk) i_stop_in_staging);
  c_stop_in_merge :
  cover property (@(posedge i_clk) i_stop_in_merge);

endmodule

// The tests set these bits, so the points are bound to the testbench.
bind tb_skr_sift skr_cover_merge u_cover_merge (
    .i_clk               (clk),
    .i_stage_overflow    (cover_stage_overflow),
    .i_ring_full_in_merge(cover_ring_full_in_merge),
    .i_stop_in_staging   (cover_stop_in_staging),
    .i_stop_in_merge     (cover_stop_in_merge)
);
