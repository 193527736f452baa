skr_desc_pkg.sv
skr_desc_lattice.sv
skr_desc_grad.sv
skr_desc_sumsq.sv
skr_desc_hist.sv
skr_desc_norm.sv
skr_desc.sv
