pkg/skr_pkg.sv
common/skr_ram_pkg.sv
common/skr_ram_sp.sv
common/skr_ram_1r1w.sv
common/skr_fifo.sv
common/skr_skid.sv
match/skr_match_pkg.sv
match/skr_match_check.sv
match/skr_match_regs.sv
match/skr_match_seq.sv
match/skr_match_rd.sv
match/skr_match_qload.sv
match/skr_match_map.sv
match/skr_match_pe.sv
match/skr_match_group.sv
match/skr_match_array.sv
match/skr_match_out.sv
match/skr_match.sv
