pkg/skr_pkg.sv
common/skr_ram_pkg.sv
common/skr_ram_sp.sv
common/skr_ram_1r1w.sv
common/skr_fifo.sv
common/skr_skid.sv
fetch/skr_fetch_pkg.sv
fetch/skr_fetch_issue.sv
fetch/skr_fetch_unpack.sv
fetch/skr_fetch.sv
fetch/skr_axi_wr_core.sv
fetch/skr_axi_wr_arb.sv
fetch/skr_ring_writer_core.sv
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
refine/skr_kp_tables_pkg.sv
arith/skr_arith_pkg.sv
arith/skr_mult_pipe.sv
arith/skr_rsqrt_newton.sv
arith/skr_rsqrt.sv
arith/skr_cordic_vector.sv
arith/skr_cordic_rotate.sv
refine/skr_refine_pkg.sv
refine/skr_recip.sv
refine/skr_refine_fit.sv
refine/skr_refine_resp.sv
refine/skr_refine.sv
window/skr_window_pkg.sv
window/skr_window_write.sv
window/skr_window_read.sv
window/skr_window_interp.sv
window/skr_window.sv
orient/skr_orient_pkg.sv
orient/skr_orient_issue.sv
orient/skr_orient_grad.sv
orient/skr_orient_vote.sv
orient/skr_orient_peak.sv
orient/skr_orient.sv
desc/skr_desc_pkg.sv
desc/skr_desc_lattice.sv
desc/skr_desc_grad.sv
desc/skr_desc_sumsq.sv
desc/skr_desc_hist.sv
desc/skr_desc_norm.sv
desc/skr_desc.sv
select/skr_select_pkg.sv
select/skr_select_topn.sv
select/skr_select_lists.sv
select/skr_select_core.sv
select/skr_select.sv
seq/skr_freeze.sv
seq/skr_counters.sv
seq/skr_coef_regs.sv
seq/skr_cfg_ranges.sv
seq/skr_regs.sv
seq/skr_cfg_check.sv
seq/skr_seq.sv
seq/skr_cand_rows.sv
seq/skr_kp_queue.sv
seq/skr_select_ctrl.sv
seq/skr_row_retain.sv
seq/skr_kp_record.sv
seq/skr_kp_count.sv
kppath/skr_kp_path.sv
merge/skr_merge_pkg.sv
merge/skr_stage_write.sv
merge/skr_merge_heads.sv
merge/skr_merge_tree.sv
merge/skr_merge_read.sv
merge/skr_merge.sv
top/skr_sift.sv
