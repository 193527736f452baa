// Cover point of the front freeze: the freeze held for several clocks.
module skr_cover_freeze #(
    parameter int unsigned HOLD = 4  // clocks in a row that count as held
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_freeze
);

  logic [$clog2(HOLD+1)-1:0] held_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) held_r <= '0;
    else if (!i_freeze) held_r <= '0;
    else if (held_r != HOLD) held_r <= held_r + 1'b1;
  end

  c_freeze_held :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) held_r == HOLD);

endmodule

bind skr_freeze skr_cover_freeze u_cover (
    .i_clk   (i_clk),
    .i_rst_n (i_rst_n),
    .i_freeze(o_freeze[0])
);
