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

bind skr_axi_wr_core skr_axi_wr_arb_props #(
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

bind skr_ring_writer_core skr_ring_writer_props #(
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

bind skr_base_writer skr_wr_burst_props #(
    .WRITER  ("base"),
    .SEGMENTS(ROW_DEPTH + 2)
) u_base_writer_props (
    .i_clk       (i_clk),
    .i_rst_n     (i_rst_n),
    .i_stop      (i_stop),
    .i_base      (i_base_addr),
    .i_base_pitch(i_base_pitch),
    .i_capacity  ('0),
    .i_pass_start(1'b0),
    .i_enable    (i_enable),
    .i_freeze    (i_freeze),
    .i_g_valid   (i_g_valid),
    .i_g         (i_g),
    .i_aw_valid  (o_aw_valid),
    .i_aw_ready  (i_aw_ready),
    .i_aw_addr   (o_aw_addr),
    .i_aw_len    (o_aw_len),
    .i_w_valid   (o_w_valid),
    .i_w_ready   (i_w_ready),
    .i_w_last    (o_w_last)
);

bind skr_stage_write skr_wr_burst_props #(
    .WRITER     ("stage"),
    .STAGE_BEATS(STAGE_BEATS)
) u_stage_write_props (
    .i_clk       (i_clk),
    .i_rst_n     (i_rst_n),
    .i_stop      (i_stop),
    .i_base      (i_stage_base),
    .i_base_pitch('0),
    .i_capacity  (i_capacity),
    .i_pass_start(i_pass_start),
    .i_enable    (1'b0),
    .i_freeze    (1'b0),
    .i_g_valid   (1'b0),
    .i_g         ('0),
    .i_aw_valid  (o_aw_valid),
    .i_aw_ready  (i_aw_ready),
    .i_aw_addr   (o_aw_addr),
    .i_aw_len    (o_aw_len),
    .i_w_valid   (o_w_valid),
    .i_w_ready   (i_w_ready),
    .i_w_last    (o_w_last)
);

bind skr_window skr_window_props #(
    .NUM_WIN_BANKS(NUM_WIN_BANKS)
) u_window_props (
    .i_clk        (i_clk),
    .i_rst_n      (i_rst_n),
    .i_flush      (i_flush),
    .i_bank_valid (bank_valid),
    .i_hold       (hold),
    .i_bank_mask  (bank_mask),
    .i_read_en    (read_en),
    .i_write_en   (write_en),
    .i_queue_empty(queue_empty)
);

bind skr_window_read skr_window_read_props #(
    .READ_PIX     (READ_PIX),
    .NUM_WIN_BANKS(NUM_WIN_BANKS),
    .BANK_ADDR_W  (BANK_ADDR_W)
) u_window_read_props (
    .i_clk      (i_clk),
    .i_rst_n    (i_rst_n),
    .i_flush    (i_flush),
    .i_valid    (r4_valid_r),
    .i_pix_bank (pix_bank),
    .i_pix_addr (pix_addr),
    .i_bank_mask(bank_mask),
    .i_bank_addr(bank_addr)
);

bind skr_kp_queue skr_kp_queue_props #(
    .ROW_COUNT_W(ROW_COUNT_W),
    .DEPTH      (DEPTH),
    .CAP        (CAP)
) u_kp_queue_props (
    .i_clk       (i_clk),
    .i_rst_n     (i_rst_n),
    .i_flush     (i_flush),
    .i_cap_en    (i_cap_en),
    .i_push_valid(i_push_valid),
    .i_push_ready(o_push_ready),
    .i_x         (i_push_kp.x_det),
    .i_y         (i_push_kp.y_det),
    .i_first_row (i_push_first_row),
    .i_push      (push),
    .i_drop      (drop),
    .i_count     (held),
    .i_head_row  (oldest_row),
    .i_pick      (1'b1)
);
