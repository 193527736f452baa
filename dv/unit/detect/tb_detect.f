../../../rtl/pkg/skr_pkg.sv
-F ../../../rtl/common/common.f
-F ../../../rtl/detect/detect.f
-F ../../../rtl/macros/macros.f
tb_detect.sv
