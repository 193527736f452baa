skr_kp_tables_pkg.sv
skr_refine_pkg.sv
skr_recip.sv
skr_refine_fit.sv
skr_refine_resp.sv
skr_refine.sv
