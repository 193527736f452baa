skr_freeze.sv
skr_counters.sv
skr_coef_regs.sv
skr_cfg_ranges.sv
skr_regs.sv
skr_cfg_check.sv
skr_seq.sv
skr_cand_rows.sv
skr_kp_queue.sv
skr_select_ctrl.sv
skr_row_retain.sv
skr_kp_record.sv
skr_kp_count.sv
