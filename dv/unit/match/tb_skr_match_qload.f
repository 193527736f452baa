../../../rtl/pkg/skr_pkg.sv
../../../rtl/match/skr_match_pkg.sv
../../../rtl/match/skr_match_qload.sv
skr_match_unit_pkg.sv
tb_skr_match_qload.sv
