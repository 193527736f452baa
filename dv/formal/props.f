skr_fifo_props.sv
skr_axi_wr_arb_props.sv
props_bind.sv
