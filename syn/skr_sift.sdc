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

# The record merge's R channel inputs are wired straight from the engine's
# AXI pins at the top, so they get the engine budget too.
lappend engine_patterns i_r_id* i_r_data* i_r_resp* i_r_last

# GATED INPUTS
# The top gates ARREADY and RVALID into the fetcher and the merge with the
# sequencer's registered merge phase. Each is timed for setup as a unit input
# and for hold as an engine input, which is the tighter bound of its two
# sources. The fetcher's ports carry the names of the engine's own pins, so
# they are picked by the design. One timer gives current_design as a name,
# the other as an object.
set design [current_design]
if {[string match {_*_p_*} $design]} { set design [get_name $design] }
set gated_patterns {i_ar_ready i_r_valid}
if {$design eq "skr_fetch"} {
  lappend gated_patterns i_axi_arready i_axi_rvalid
}
set gated_inputs {}
foreach pattern $gated_patterns {
  foreach port [get_ports -quiet $pattern] {
    lappend gated_inputs [get_property $port name]
  }
}

set engine_inputs {}
set engine_outputs {}
foreach pattern $engine_patterns {
  foreach port [get_ports -quiet $pattern] {
    set name [get_property $port name]
    if {$name in $gated_inputs} { continue }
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
  if {$name in [concat {i_clk i_rst_n} $engine_inputs $gated_inputs]} { continue }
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

# The min delay needs -add_delay, as one of another clock would replace the max.
if {[llength $gated_inputs] > 0} {
  set_input_delay -clock unit_clk -max $unit_in_max [get_ports $gated_inputs]
  set_input_delay -clock clk -min $engine_in_min -add_delay [get_ports $gated_inputs]
}

# RESET
# The reset leaves the fabric within the engine budget, and the top's buffer
# tree from the engine pin to the fifteen units may take another 15% of the
# period. The tree only adds delay, so the min delay is the engine's.
set reset_port [get_ports i_rst_n]
set reset_in_max [expr {$engine_in_max + 0.15 * $clk_period}]
set_input_delay -clock clk -max $reset_in_max $reset_port
set_input_delay -clock clk -min $engine_in_min $reset_port

# The reset net is unbuffered until placement, so its paths are cut here
# and syn/time_reset.tcl restores them at clock tree synthesis.
set_false_path -from $reset_port

# PORT LOADS
set data_inputs [concat $engine_inputs $gated_inputs $unit_inputs]
if {[llength $data_inputs] > 0} {
  set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y [get_ports $data_inputs]
}
set_load 3.0 [all_outputs]

# STATIC SETTINGS
# The staging area is captured at frame start and held through the frame.
set stage_inputs [get_ports -quiet {i_stage_base[*] i_stage_size[*]}]
if {[llength $stage_inputs] > 0} {
  set_false_path -from $stage_inputs
}
