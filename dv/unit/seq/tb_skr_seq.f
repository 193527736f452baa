../../../rtl/pkg/skr_pkg.sv
../../../rtl/seq/skr_cfg_check.sv
../../../rtl/seq/skr_seq.sv
tb_skr_seq.sv
