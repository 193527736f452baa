[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 3
cover: mode cover
cover: depth 30

[engines]
prove: smtbmc yices
cover: smtbmc boolector

[script]
read_slang -D SYNTHESIS -D FORMAL --top fv_axi_wr_arb skr_pkg.sv skr_ram_pkg.sv skr_fifo.sv skr_axi_wr_core.sv skr_axi_wr_arb_props.sv fv_wr_source.sv fv_axi_wr_env.sv fv_axi_wr_arb.sv
prep -top fv_axi_wr_arb

[files]
../../rtl/pkg/skr_pkg.sv
../../rtl/common/skr_ram_pkg.sv
../../rtl/common/skr_fifo.sv
../../rtl/fetch/skr_axi_wr_core.sv
skr_axi_wr_arb_props.sv
fv_wr_source.sv
fv_axi_wr_env.sv
fv_axi_wr_arb.sv
