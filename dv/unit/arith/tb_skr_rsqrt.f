../../../rtl/pkg/skr_pkg.sv
../common/skr_unit_pkg.sv
tb_skr_rsqrt.sv
