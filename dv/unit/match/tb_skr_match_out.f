../../../rtl/pkg/skr_pkg.sv
../../../rtl/match/skr_match_pkg.sv
../../../rtl/match/skr_match_out.sv
tb_skr_match_out.sv
