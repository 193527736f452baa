[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 4
cover: mode cover
cover: depth 30

[engines]
prove: smtbmc yices
cover: smtbmc boolector

[script]
read_slang -D SYNTHESIS -D FORMAL --top fv_merge_pick skr_pkg.sv skr_merge_pkg.sv fv_ram_sp.sv skr_merge_heads.sv skr_merge_tree.sv skr_merge_heads_props.sv fv_merge_pick.sv
prep -top fv_merge_pick

[files]
../../rtl/pkg/skr_pkg.sv
../../rtl/merge/skr_merge_pkg.sv
../../rtl/merge/skr_merge_heads.sv
../../rtl/merge/skr_merge_tree.sv
fv_ram_sp.sv
skr_merge_heads_props.sv
fv_merge_pick.sv
