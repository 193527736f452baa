skr_orient_pkg.sv
skr_orient_issue.sv
skr_orient_grad.sv
skr_orient_vote.sv
skr_orient_peak.sv
skr_orient.sv
