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

bind skr_axi_wr_arb skr_axi_wr_arb_props #(
    .MAX_BURSTS(MAX_BURSTS)
) u_wr_arb_props (
    .i_clk          (i_clk),
    .i_rst_n        (i_rst_n),
    .i_base_aw_valid(i_base_aw_valid),
    .i_base_aw_ready(o_base_aw_ready),
    .i_base_aw_addr (i_base_aw_addr),
    .i_base_aw_len  (i_base_aw_len),
    .i_base_w_valid (i_base_w_valid),
    .i_base_w_ready (o_base_w_ready),
    .i_base_w_data  (i_base_w_data),
    .i_base_w_strb  (i_base_w_strb),
    .i_base_w_last  (i_base_w_last),
    .i_base_b_valid (o_base_b_valid),
    .i_base_b_error (o_base_b_error),
    .i_ring_aw_valid(i_ring_aw_valid),
    .i_ring_aw_ready(o_ring_aw_ready),
    .i_ring_aw_addr (i_ring_aw_addr),
    .i_ring_aw_len  (i_ring_aw_len),
    .i_ring_w_valid (i_ring_w_valid),
    .i_ring_w_ready (o_ring_w_ready),
    .i_ring_w_data  (i_ring_w_data),
    .i_ring_w_strb  (i_ring_w_strb),
    .i_ring_w_last  (i_ring_w_last),
    .i_ring_b_valid (o_ring_b_valid),
    .i_ring_b_error (o_ring_b_error),
    .i_axi_awvalid  (o_axi_awvalid),
    .i_axi_awready  (i_axi_awready),
    .i_axi_awaddr   (o_axi_awaddr),
    .i_axi_awlen    (o_axi_awlen),
    .i_axi_wvalid   (o_axi_wvalid),
    .i_axi_wready   (i_axi_wready),
    .i_axi_wdata    (o_axi_wdata),
    .i_axi_wstrb    (o_axi_wstrb),
    .i_axi_wlast    (o_axi_wlast),
    .i_axi_bvalid   (i_axi_bvalid),
    .i_axi_bready   (o_axi_bready),
    .i_axi_bid      (i_axi_bid),
    .i_axi_bresp    (i_axi_bresp),
    .i_pick         (1'b1),
    .o_pend_aw      (),
    .o_pend_w       (),
    .o_pend_b       ()
);
