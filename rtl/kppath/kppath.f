skr_kp_path.sv
