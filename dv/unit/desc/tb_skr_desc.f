../common/skr_unit_pkg.sv
tb_skr_desc.sv
