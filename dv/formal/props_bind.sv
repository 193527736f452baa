// Property checkers bound into every instance of their units for simulation.
bind skr_fifo skr_fifo_props #(
    .DEPTH(DEPTH),
    .WIDTH(WIDTH)
) u_fifo_props (
    .i_clk  (i_clk),
    .i_rst_n(i_rst_n),
    .i_push (i_push),
    .i_data (i_data),
    .i_full (o_full),
    .i_pop  (i_pop),
    .i_head (o_data),
    .i_empty(o_empty),
    .i_count(o_count),
    .i_pick (1'b1)
);
