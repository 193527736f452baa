-F ../../../rtl/macros/macros.f
../../../rtl/pkg/skr_pkg.sv
../common/skr_unit_pkg.sv
-F ../../../rtl/common/common.f
../../../rtl/seq/skr_freeze.sv
-F ../../../rtl/window/window.f
-F ../../formal/props.f
tb_skr_window.sv
