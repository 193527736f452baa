skr_filter_pkg.sv
skr_filter_dot.sv
skr_filter_vert.sv
skr_filter_horz.sv
skr_filter_bank.sv
