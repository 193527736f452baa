# Times in picoseconds, the unit of the ASAP7 libraries.
set clk_period 1739
set clk_port [get_ports i_clk]

create_clock -name clk -period $clk_period $clk_port
set_clock_uncertainty 40 [get_clocks clk]

# NEIGHBOUR CLOCK
# A unit's own ports face flops of a neighbouring unit on the same clock tree.
# The virtual clock stands for that neighbour. Its source latency is the
# unit's own insertion delay, which syn/port_latency.tcl measures after clock
# tree synthesis and sets with -source, because a latency given without it is
# dropped there. Before that every clock is ideal and the latency is zero.
create_clock -name unit_clk -period $clk_period
set_clock_uncertainty 40 [get_clocks unit_clk]

# ENGINE PORTS
# The AXI4, APB4 and interrupt ports face a registered bus fabric that uses
# no more than a fifth of the period before or after its own flops.
set engine_patterns {
  i_axi_* o_axi_*
  i_psel i_penable i_pwrite i_paddr* i_pwdata* i_pstrb* i_pprot*
  o_prdata* o_pready o_pslverr o_irq
}
set engine_inputs {}
set engine_outputs {}
foreach pattern $engine_patterns {
  foreach port [get_ports -quiet $pattern] {
    set name [get_property $port name]
    if {[get_property $port direction] eq "input"} {
      lappend engine_inputs $name
    } else {
      lappend engine_outputs $name
    }
  }
}

set engine_in_max [expr {0.2 * $clk_period}]
set engine_in_min 20
set engine_out_max [expr {0.2 * $clk_period}]
set engine_out_min 0

if {[llength $engine_inputs] > 0} {
  set_input_delay -clock clk -max $engine_in_max [get_ports $engine_inputs]
  set_input_delay -clock clk -min $engine_in_min [get_ports $engine_inputs]
}
if {[llength $engine_outputs] > 0} {
  set_output_delay -clock clk -max $engine_out_max [get_ports $engine_outputs]
  set_output_delay -clock clk -min $engine_out_min [get_ports $engine_outputs]
}

# UNIT PORTS
# A unit output must leave within 25% of the period after the clock, and a
# unit input may use 65% of it less setup. The other 10% (174 ps) is kept for
# the wire between two units and the skew between their clock pins, so a
# path from a flop of one unit to a flop of another meets the clock once both
# units meet these budgets, and a path through a unit from port to port
# cannot meet them.
set unit_in_max [expr {0.35 * $clk_period}]
set unit_out_max [expr {0.75 * $clk_period}]

# Hold is budgeted apart. The skew limit between two units' clock pins is
# 50 ps of the 174 ps kept above, and the fastest clock-to-output of an ASAP7
# flop at the BC corner is 30 ps, so an input may change 20 ps before its
# own clock edge, and an output may change no earlier than that. Hold is
# repaired inside the receiving unit.
#
# After clock tree synthesis the edge of an input is that of the earliest
# flop or macro that captures it, and never earlier than the unit's earliest
# flop (syn/unit_ports.tcl). Taking the unit's earliest flop for every input
# added the skew inside the unit's own tree to the 50 ps limit, up to 25 ps
# in the refiner, and padded each of its snapshot inputs for it.
set skew_limit 50
set fastest_clk_to_q 30
set unit_in_min [expr {$fastest_clk_to_q - $skew_limit}]
set unit_out_min [expr {$skew_limit - $fastest_clk_to_q}]

set unit_inputs {}
foreach port [get_ports -quiet -filter "direction == input" *] {
  set name [get_property $port name]
  if {$name in [concat {i_clk i_rst_n} $engine_inputs]} { continue }
  lappend unit_inputs $name
}
set unit_outputs {}
foreach port [get_ports -quiet -filter "direction == output" *] {
  set name [get_property $port name]
  if {$name in $engine_outputs} { continue }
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

# PORT LOADS
# The reset input is left untimed here because its net is unbuffered until
# placement, and syn/time_reset.tcl times it from clock tree synthesis on.
set data_inputs [concat $engine_inputs $unit_inputs]
if {[llength $data_inputs] > 0} {
  set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y [get_ports $data_inputs]
}
set_load 3.0 [all_outputs]

# STATIC SETTINGS
set_false_path -from [get_ports -quiet {i_stage_base[*]}] ;# captured at frame start, held through the frame
set_false_path -from [get_ports -quiet {i_stage_size[*]}] ;# captured at frame start, held through the frame
