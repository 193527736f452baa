skr_cover_seq.sv
skr_cover_ring.sv
skr_cover_detect.sv
skr_cover_fetch.sv
skr_cover_freeze.sv
skr_cover_merge.sv
