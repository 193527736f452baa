-F ../../../rtl/macros/macros.f
../../../rtl/pkg/skr_pkg.sv
-F ../../../rtl/common/common.f
-F ../../../rtl/select/select.f
-F ../../formal/props.f
tb_skr_select_bench.sv
tb_skr_select.sv
