# Flop-to-flop paths of the whole engine that miss the clock, by a timing
# of the synthesized netlist without wires. Port delays play no part in
# these paths, so only the clock is given.
foreach lib $::env(CROSSING_LIBS) { read_liberty $lib }
read_verilog $::env(CROSSING_NETLIST)
link_design skr_sift

create_clock -name clk -period 1739 [get_ports i_clk]
set_clock_uncertainty 40 [get_clocks clk]

report_checks -from [all_registers -clock_pins] -to [all_registers -data_pins] \
  -group_path_count 1000000 -endpoint_path_count 1 -slack_max 0 -format summary \
  > $::env(CROSSING_REPORT)
exit
