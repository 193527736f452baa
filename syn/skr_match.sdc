# Times in picoseconds, the unit of the ASAP7 libraries.
set clk_period 1739
set clk_port [get_ports i_clk]

create_clock -name clk -period $clk_period $clk_port
set_clock_uncertainty 40 [get_clocks clk]

# NEIGHBOUR CLOCK
# A matcher unit's own ports face flops of a neighbouring unit on the same
# clock tree. The virtual clock stands for that neighbour, with the unit's own
# insertion delay as its source latency once the clock tree is built.
create_clock -name unit_clk -period $clk_period
set_clock_uncertainty 40 [get_clocks unit_clk]

# MATCHER PORTS
# The AXI4, APB4 and interrupt ports face a registered bus fabric that uses
# no more than a fifth of the period before or after its own flops.
set matcher_patterns {
  i_axi_* o_axi_*
  i_psel i_penable i_pwrite i_paddr* i_pwdata* i_pstrb* i_pprot*
  o_prdata* o_pready o_pslverr o_irq
}
set matcher_inputs {}
set matcher_outputs {}
foreach pattern $matcher_patterns {
  foreach port [get_ports -quiet $pattern] {
    set name [get_property $port name]
    if {[get_property $port direction] eq "input"} {
      lappend matcher_inputs $name
    } else {
      lappend matcher_outputs $name
    }
  }
}

set fabric_max [expr {0.2 * $clk_period}]
set fabric_in_min 20
set fabric_out_min 0

if {[llength $matcher_inputs] > 0} {
  set_input_delay -clock clk -max $fabric_max [get_ports $matcher_inputs]
  set_input_delay -clock clk -min $fabric_in_min [get_ports $matcher_inputs]
}
if {[llength $matcher_outputs] > 0} {
  set_output_delay -clock clk -max $fabric_max [get_ports $matcher_outputs]
  set_output_delay -clock clk -min $fabric_out_min [get_ports $matcher_outputs]
}

# UNIT PORTS
# A unit output leaves within 25% of the period and a unit input may use 65%
# of it less setup. The other 10% is kept for the wire between two units and
# the skew between their clock pins. The whole matcher has no such ports, and
# a unit synthesized on its own is timed by these budgets.
set unit_in_max [expr {0.35 * $clk_period}]
set unit_out_max [expr {0.75 * $clk_period}]

# Hold is budgeted apart: a skew limit of 50 ps between two units' clock pins
# against the fastest BC clock-to-output of 30 ps, repaired in the receiver.
set skew_limit 50
set fastest_clk_to_q 30
set unit_in_min [expr {$fastest_clk_to_q - $skew_limit}]
set unit_out_min [expr {$skew_limit - $fastest_clk_to_q}]

set unit_inputs {}
foreach port [get_ports -quiet -filter "direction == input" *] {
  set name [get_property $port name]
  if {$name in [concat {i_clk i_rst_n} $matcher_inputs]} { continue }
  lappend unit_inputs $name
}
set unit_outputs {}
foreach port [get_ports -quiet -filter "direction == output" *] {
  set name [get_property $port name]
  if {$name in $matcher_outputs} { continue }
  lappend unit_outputs $name
}

if {[llength $unit_inputs] > 0} {
  set_input_delay -clock unit_clk -max $unit_in_max [get_ports $unit_inputs]
  set_input_delay -clock unit_clk -min $unit_in_min [get_ports $unit_inputs]
}
if {[llength $unit_outputs] > 0} {
  set_output_delay -clock unit_clk -max $unit_out_max [get_ports $unit_outputs]
  set_output_delay -clock unit_clk -min $unit_out_min [get_ports $unit_outputs]
}

# RESET
# The reset leaves the fabric within its fifth of the period, and the top's
# buffer tree from the matcher pin to its units may take another 15% of the
# period. The tree only adds delay, so the min delay is the fabric's.
set reset_port [get_ports i_rst_n]
set reset_in_max [expr {$fabric_max + 0.15 * $clk_period}]
set_input_delay -clock clk -max $reset_in_max $reset_port
set_input_delay -clock clk -min $fabric_in_min $reset_port

# The reset net is unbuffered until placement, so its paths are cut here
# and timed by the layout from clock tree synthesis on.
set_false_path -from $reset_port

# PORT LOADS
set data_inputs [concat $matcher_inputs $unit_inputs]
if {[llength $data_inputs] > 0} {
  set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y [get_ports $data_inputs]
}
set_load 3.0 [all_outputs]
