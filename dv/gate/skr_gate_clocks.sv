// Clock count of a top-level run, printed when it ends.
module skr_gate_clocks;

  final $display("gate: %0d clocks simulated", tb_skr_sift.cycle);

endmodule
