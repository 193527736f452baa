skr_fifo_props.sv
skr_axi_wr_arb_props.sv
skr_ring_writer_props.sv
skr_freeze_props.sv
skr_merge_heads_props.sv
skr_wr_burst_props.sv
skr_window_props.sv
skr_window_read_props.sv
skr_kp_queue_props.sv
props_bind.sv
