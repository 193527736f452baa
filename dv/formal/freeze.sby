[tasks]
prove
cover

[options]
prove: mode prove
cover: mode cover
cover: depth 10

[engines]
prove: abc pdr
cover: smtbmc boolector

[script]
read_slang -D SYNTHESIS -D FORMAL --top fv_freeze skr_pkg.sv skr_freeze.sv skr_freeze_props.sv fv_freeze.sv
prep -top fv_freeze

[files]
../../rtl/pkg/skr_pkg.sv
../../rtl/seq/skr_freeze.sv
skr_freeze_props.sv
fv_freeze.sv
