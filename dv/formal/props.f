skr_fifo_props.sv
skr_axi_wr_arb_props.sv
skr_ring_writer_props.sv
skr_freeze_props.sv
skr_merge_heads_props.sv
props_bind.sv
