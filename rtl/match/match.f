skr_match_pkg.sv
skr_match_check.sv
skr_match_regs.sv
skr_match_seq.sv
skr_match_rd.sv
skr_match_qload.sv
skr_match_map.sv
skr_match_pe.sv
skr_match_group.sv
skr_match_array.sv
skr_match_out.sv
skr_match.sv
