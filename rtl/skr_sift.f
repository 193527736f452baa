pkg/skr_pkg.sv
common/skr_ram_sp.sv
common/skr_ram_1r1w.sv
common/skr_fifo.sv
fetch/skr_fetch_pkg.sv
fetch/skr_fetch_issue.sv
fetch/skr_fetch_unpack.sv
fetch/skr_fetch.sv
fetch/skr_axi_wr_arb.sv
fetch/skr_ring_writer.sv
fetch/skr_base_writer.sv
filter/skr_filter_pkg.sv
filter/skr_filter_dot.sv
filter/skr_filter_vert.sv
filter/skr_filter_horz.sv
filter/skr_filter_bank.sv
detect/skr_detect_pkg.sv
detect/skr_extremum.sv
detect/skr_capture_ctrl.sv
detect/skr_cand_queue.sv
detect/skr_detect.sv
seq/skr_freeze.sv
seq/skr_counters.sv
seq/skr_coef_regs.sv
seq/skr_regs.sv
seq/skr_cfg_check.sv
seq/skr_seq.sv
seq/skr_cand_record.sv
top/skr_sift.sv
