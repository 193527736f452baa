skr_fifo_props.sv
props_bind.sv
