pkg/skr_pkg.sv
