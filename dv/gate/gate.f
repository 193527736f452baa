../../rtl/pkg/skr_pkg.sv
skr_sift_netlist_wrap.sv
