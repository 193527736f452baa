// Cover point of the stripe fetcher: a bubble in the pair stream of a stripe.
module skr_cover_fetch (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_freeze,
    input logic i_stop,
    input logic i_pix_valid,
    input logic i_pix_eos
);

  // A pair taken last clock that did not end the stripe
  logic mid_stripe_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) mid_stripe_r <= 1'b0;
    else mid_stripe_r <= i_pix_valid && !i_freeze && !i_stop && !i_pix_eos;
  end

  c_underrun :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) mid_stripe_r && !i_pix_valid && !i_freeze && !i_stop);

endmodule

bind skr_fetch skr_cover_fetch u_cover (
    .i_clk      (i_clk),
    .i_rst_n    (i_rst_n),
    .i_freeze   (i_freeze),
    .i_stop     (i_stop),
    .i_pix_valid(o_pix_valid),
    .i_pix_eos  (o_pix.eos)
);
