tb_skr_desc.sv
