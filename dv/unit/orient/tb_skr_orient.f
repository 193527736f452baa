-F ../../../rtl/macros/macros.f
../../../rtl/pkg/skr_pkg.sv
../common/skr_unit_pkg.sv
-F ../../../rtl/common/common.f
../../../rtl/refine/skr_kp_tables_pkg.sv
../../../rtl/refine/skr_refine_pkg.sv
../../../rtl/refine/skr_recip.sv
-F ../../../rtl/arith/arith.f
-F ../../../rtl/orient/orient.f
-F ../../formal/props.f
tb_skr_orient.sv
