skr_fetch_pkg.sv
skr_fetch_issue.sv
skr_fetch_unpack.sv
skr_fetch.sv
skr_axi_wr_core.sv
skr_axi_wr_arb.sv
skr_ring_writer_core.sv
skr_ring_writer.sv
skr_base_writer.sv
