../../../rtl/pkg/skr_pkg.sv
-F ../../../rtl/macros/macros.f
-F ../../../rtl/common/common.f
../../../rtl/match/skr_match_pkg.sv
../../../rtl/match/skr_match_rd.sv
skr_match_unit_pkg.sv
tb_skr_match_rd.sv
