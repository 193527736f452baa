../../../rtl/pkg/skr_pkg.sv
../../../rtl/match/skr_match_pkg.sv
../../../rtl/match/skr_match_map.sv
tb_skr_match_map.sv
