skr_ram_pkg.sv
skr_ram_sp.sv
skr_ram_1r1w.sv
skr_fifo.sv
skr_skid.sv
