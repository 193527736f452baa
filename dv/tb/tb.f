+incdir+.
skr_tb_base_pkg.sv
skr_tb_pkg.sv
skr_tb_axi_mem.sv
skr_tb_axi_check.sv
tb_skr_sift.sv
