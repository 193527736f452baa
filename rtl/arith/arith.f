skr_arith_pkg.sv
skr_mult_pipe.sv
skr_rsqrt_newton.sv
skr_rsqrt.sv
skr_cordic_vector.sv
skr_cordic_rotate.sv
