tb_skr_cordic_rotate.sv
