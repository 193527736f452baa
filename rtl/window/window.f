skr_window_pkg.sv
skr_window_write.sv
skr_window_read.sv
skr_window_interp.sv
skr_window.sv
