tb_skr_cordic_vector.sv
