// Clock count of a top-level run, printed when it ends.
module skr_gate_clocks;

  final $display("gate: %0d clocks simulated", skr_tb_base_pkg::skr_tb_log::cycle);

endmodule
