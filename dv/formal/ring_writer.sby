[tasks]
desc1 desc1 prove
desc0 desc0 prove
desc1_cover desc1 cover

[options]
prove: mode prove
prove: depth 6
cover: mode cover
cover: depth 40

[engines]
prove: smtbmc yices
cover: smtbmc boolector

[script]
desc1: read_slang -D SYNTHESIS -D FORMAL -G DESC_EN=1 --top fv_ring_writer skr_pkg.sv skr_ram_pkg.sv skr_fifo.sv skr_ring_writer_core.sv skr_ring_writer_props.sv fv_axi_wr_env.sv fv_ring_writer.sv
desc0: read_slang -D SYNTHESIS -D FORMAL -G DESC_EN=0 --top fv_ring_writer skr_pkg.sv skr_ram_pkg.sv skr_fifo.sv skr_ring_writer_core.sv skr_ring_writer_props.sv fv_axi_wr_env.sv fv_ring_writer.sv
prep -top fv_ring_writer

[files]
../../rtl/pkg/skr_pkg.sv
../../rtl/common/skr_ram_pkg.sv
../../rtl/common/skr_fifo.sv
../../rtl/fetch/skr_ring_writer_core.sv
skr_ring_writer_props.sv
fv_axi_wr_env.sv
fv_ring_writer.sv
