[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 3
cover: mode cover
cover: depth 32

[engines]
prove: smtbmc yices
cover: smtbmc yices

[script]
read_slang -D SYNTHESIS -D FORMAL --top fv_base_writer skr_pkg.sv skr_ram_pkg.sv skr_fifo.sv skr_base_writer.sv skr_wr_burst_props.sv fv_axi_wr_env.sv fv_base_writer.sv
prep -top fv_base_writer
techmap t:$shiftx
setundef -anyseq

[files]
../../rtl/pkg/skr_pkg.sv
../../rtl/common/skr_ram_pkg.sv
../../rtl/common/skr_fifo.sv
../../rtl/fetch/skr_base_writer.sv
skr_wr_burst_props.sv
fv_axi_wr_env.sv
fv_base_writer.sv
