// Cover points of the detector capture: several candidates in a clock and a full queue.
module skr_cover_detect
  import skr_detect_pkg::*;
(
    input logic       i_clk,
    input logic       i_rst_n,
    input logic       i_shift,
    input cand_mask_t i_flags,
    input logic       i_queue_room_low
);

  c_two_candidates :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_shift && $countones(i_flags) >= 2);
  c_queue_freeze :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_queue_room_low);

endmodule

bind skr_capture_ctrl skr_cover_detect u_cover (
    .i_clk           (i_clk),
    .i_rst_n         (i_rst_n),
    .i_shift         (i_shift),
    .i_flags         (i_flags),
    .i_queue_room_low(i_queue_room_low)
);
