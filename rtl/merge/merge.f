skr_merge_pkg.sv
skr_stage_write.sv
skr_merge_heads.sv
skr_merge_tree.sv
skr_merge_read.sv
skr_merge.sv
