tb_skr_rsqrt.sv
