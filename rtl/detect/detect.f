skr_detect_pkg.sv
skr_extremum.sv
skr_capture_ctrl.sv
skr_cand_queue.sv
skr_detect.sv
