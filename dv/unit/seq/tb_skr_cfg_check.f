../../../rtl/pkg/skr_pkg.sv
../../../rtl/seq/skr_cfg_ranges.sv
../../../rtl/seq/skr_cfg_check.sv
tb_skr_cfg_check.sv
