// Property checkers bound into every instance of their units for simulation.
bind skr_fifo skr_fifo_props #(
    .DEPTH(DEPTH),
    .WIDTH(WIDTH)
) u_fifo_props (
    .i_clk  (i_clk),
    .i_rst_n(i_rst_n),
    .i_flush(i_flush),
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

bind skr_ring_writer skr_ring_writer_props #(
    .DESC_EN   (DESC_EN),
    .MAX_BURSTS(MAX_BURSTS)
) u_ring_writer_props (
    .i_clk         (i_clk),
    .i_rst_n       (i_rst_n),
    .i_slot_req    (i_slot_req),
    .i_slot_grant  (o_slot_grant),
    .i_rec_take    (o_rec_take),
    .i_beat_valid  (i_beat_valid),
    .i_beat_ready  (o_beat_ready),
    .i_beat_data   (i_beat_data),
    .i_ring_base   (i_ring_base),
    .i_ring_size   (i_ring_size),
    .i_ring_clear  (i_ring_clear),
    .i_rd_index    (i_rd_index),
    .i_stop        (i_stop),
    .i_stop_rewind (i_stop_rewind),
    .i_wr_index    (o_wr_index),
    .i_issued_index(o_issued_index),
    .i_visible     (o_visible),
    .i_drop_full   (o_drop_full),
    .i_aw_valid    (o_aw_valid),
    .i_aw_ready    (i_aw_ready),
    .i_aw_addr     (o_aw_addr),
    .i_aw_len      (o_aw_len),
    .i_w_valid     (o_w_valid),
    .i_w_ready     (i_w_ready),
    .i_w_data      (o_w_data),
    .i_w_last      (o_w_last),
    .i_b_valid     (i_b_valid),
    .i_b_error     (i_b_error),
    .i_pick        (1'b1),
    .o_slot_open   (),
    .o_w_open      (),
    .o_b_open      ()
);

bind skr_freeze skr_freeze_props #(
    .NUM_REQ   (NUM_REQ),
    .NUM_COPIES(NUM_COPIES)
) u_freeze_props (
    .i_clk   (i_clk),
    .i_rst_n (i_rst_n),
    .i_req   (i_req),
    .i_freeze(o_freeze)
);

bind skr_merge skr_merge_heads_props u_merge_heads_props (
    .i_clk         (i_clk),
    .i_rst_n       (i_rst_n),
    .i_pass_start  (i_pass_start),
    .i_stage       (stage),
    .i_stage_row   (stage_row),
    .i_segment_open(segment_open),
    .i_pick        (pick),
    .i_pick_segment(pick_segment),
    .i_picked      (picked),
    .i_picked_index(picked_index),
    .i_heads       (heads),
    .i_fresh       (fresh),
    .i_pick_open   (active_r && read_room && !i_stop && !overflow),
    .i_choose      (1'b1)
);
