../../rtl/pkg/skr_pkg.sv
../../rtl/match/skr_match_pkg.sv
skr_match_netlist_wrap.sv
