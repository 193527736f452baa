// Cover points of the ring writer: a record split at 4 KB and the ring wrapping.
module skr_cover_ring (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_second_burst,
    input logic i_wrap
);

  c_split_record :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_second_burst);
  c_ring_wrap :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_wrap);

endmodule

bind skr_ring_writer_core skr_cover_ring u_cover (
    .i_clk         (i_clk),
    .i_rst_n       (i_rst_n),
    .i_second_burst(aw_valid_r && i_aw_ready && aw_second_r),
    .i_wrap        (issue && issued_next == '0)
);
