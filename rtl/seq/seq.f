skr_freeze.sv
skr_counters.sv
skr_coef_regs.sv
skr_regs.sv
skr_cfg_check.sv
skr_seq.sv
skr_cand_record.sv
