../../../rtl/pkg/skr_pkg.sv
-F ../../../rtl/macros/macros.f
-F ../../../rtl/common/common.f
../../../rtl/match/skr_match_pkg.sv
../../../rtl/match/skr_match_pe.sv
../../../rtl/match/skr_match_group.sv
../../../rtl/match/skr_match_array.sv
tb_skr_match_array.sv
