skr_select_pkg.sv
skr_select_topn.sv
skr_select_lists.sv
skr_select_core.sv
skr_select.sv
