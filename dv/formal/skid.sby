[tasks]
prove
cover

[options]
prove: mode prove
cover: mode cover
cover: depth 12

[engines]
prove: abc pdr
cover: smtbmc boolector

[script]
read_slang -D SYNTHESIS -D FORMAL --top fv_skid skr_skid.sv fv_skid.sv
prep -top fv_skid

[files]
../../rtl/common/skr_skid.sv
fv_skid.sv
