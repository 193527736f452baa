[tasks]
desc1_shape desc1 shape
desc1_order desc1 order
desc0_shape desc0 shape
desc0_order desc0 order
desc1_cover desc1 cover

[options]
shape: mode prove
order: mode prove
order: depth 4
cover: mode cover
cover: depth 40

[engines]
shape: abc pdr
order: smtbmc yices
cover: smtbmc boolector

[script]
desc1: read_slang -D SYNTHESIS -D FORMAL -G DESC_EN=1 --top fv_stage_write skr_pkg.sv skr_merge_pkg.sv skr_stage_write.sv skr_wr_burst_props.sv fv_axi_wr_env.sv fv_stage_write.sv
desc0: read_slang -D SYNTHESIS -D FORMAL -G DESC_EN=0 --top fv_stage_write skr_pkg.sv skr_merge_pkg.sv skr_stage_write.sv skr_wr_burst_props.sv fv_axi_wr_env.sv fv_stage_write.sv
prep -top fv_stage_write
shape: chformal -assert -remove t:$check a:src=*fv_stage_write.sv* %i
shape: chformal -assert -remove t:$check c:*a_stage_* %i
order: chformal -assert2assume t:$check c:*a_burst_* %i

[files]
../../rtl/pkg/skr_pkg.sv
../../rtl/merge/skr_merge_pkg.sv
../../rtl/merge/skr_stage_write.sv
skr_wr_burst_props.sv
fv_axi_wr_env.sv
fv_stage_write.sv
