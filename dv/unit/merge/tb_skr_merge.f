../../../rtl/pkg/skr_pkg.sv
-F ../../../rtl/macros/macros.f
-F ../../../rtl/common/common.f
../../../rtl/fetch/skr_axi_wr_core.sv
../../../rtl/fetch/skr_axi_wr_arb.sv
../../../rtl/fetch/skr_ring_writer_core.sv
../../../rtl/fetch/skr_ring_writer.sv
-F ../../../rtl/merge/merge.f
-F ../../formal/props.f
tb_skr_merge.sv
