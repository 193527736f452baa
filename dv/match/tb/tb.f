+incdir+.
+incdir+../../tb
../../tb/skr_tb_base_pkg.sv
../../tb/skr_tb_axi_mem.sv
skr_match_tb_pkg.sv
skr_match_tb_axi_check.sv
tb_skr_match.sv
