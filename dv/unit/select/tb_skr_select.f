+incdir+.
-F ../../../rtl/macros/macros.f
../../../rtl/pkg/skr_pkg.sv
-F ../../../rtl/common/common.f
../../../rtl/refine/skr_refine_pkg.sv
-F ../../../rtl/select/select.f
../../../rtl/seq/skr_select_ctrl.sv
../../../rtl/seq/skr_kp_queue.sv
../../../rtl/seq/skr_cand_rows.sv
-F ../../formal/props.f
tb_skr_select_bench.sv
tb_skr_select_ctrl_bench.sv
tb_skr_kp_queue_bench.sv
tb_skr_cand_rows_bench.sv
tb_skr_select.sv
