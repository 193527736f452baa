source [file join [file dirname [info script]] unit_ports.tcl]

# UNIT PORTS AFTER ROUTING
# The insertion set after clock tree synthesis came from estimated wires, so
# it is measured again on the extracted ones before the figures are taken.
# The constraints of the figures go beside 6_final.sdc, which the flow copies
# from the routing stage.
lassign [skr_read_insertion $::env(REPORTS_DIR)/4_port_latency.rpt] tree_latest tree_earliest
set tree_spread [expr {$tree_latest - $tree_earliest}]
set unit_inputs [skr_direction [skr_port_delays clk 1] input]
set unit_outputs {}
dict for {port bounds} [skr_direction [skr_port_delays unit_clk 0] output] {
  dict set bounds min [expr {[dict get $bounds min] - $tree_spread}]
  dict set unit_outputs $port $bounds
}
skr_time_unit_ports $unit_inputs clk $unit_outputs $::env(REPORTS_DIR)/6_port_latency.rpt
write_sdc $::env(RESULTS_DIR)/6_figures.sdc

set figures_file [open $::env(REPORTS_DIR)/6_figures.rpt w]
set block [ord::get_db_block]

# CELLS AND MACROS
set cells 0
set macros 0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if {[$master isBlock]} {
    incr macros
  } elseif {![$master isFiller] && [$master getType] ne "CORE_WELLTAP"} {
    incr cells
  }
}
puts $figures_file "cells $cells"
puts $figures_file "macros $macros"

# HOLD BUFFERS
# The hold repair names its buffers hold<N>, and those left in the routed
# design are counted.
set hold_buffers 0
foreach inst [$block getInsts] {
  if {[regexp {^hold[0-9]+$} [$inst getName]]} { incr hold_buffers }
}
puts $figures_file "hold_buffers $hold_buffers"

# Signal nets with more than one pin and no wire were left unrouted.
set unrouted 0
foreach net [$block getNets] {
  if {[$net getSigType] in {POWER GROUND}} { continue }
  if {[llength [$net getITerms]] + [llength [$net getBTerms]] < 2} { continue }
  if {[$net getWire] eq "NULL"} { incr unrouted }
}
puts $figures_file "unrouted_nets $unrouted"

# SLACK AT EACH CORNER
# Slacks are written unrounded, as a miss of a few hundredths of a
# picosecond would otherwise read as -0.0 and pass.
foreach corner {WC BC} {
  puts $figures_file "setup_slack_ps_$corner [worst_slack -max -corner $corner]"
  puts $figures_file "hold_slack_ps_$corner [worst_slack -min -corner $corner]"
}

# RESET AT EACH CORNER
# A corner with no timed reset path leaves no line, which the table fails.
set reset_port [get_ports i_rst_n]
foreach corner {WC BC} {
  foreach {bound check} {max setup min hold} {
    set paths [find_timing_paths -from $reset_port -path_delay $bound -corner $corner]
    if {[llength $paths] == 0} { continue }
    set slack [get_property [lindex $paths 0] slack]
    puts $figures_file "reset_${check}_slack_ps_$corner $slack"
  }
}

# ENDPOINTS WITHOUT A TIMED PATH
# Each register data pin or output port that has no setup or no hold path
# is listed with the tie cell that drives it, directly or through buffers
# and inverters that the repair may have put on a tie net, or else with the
# startpoints of its fan-in. syn/pnr_figures.py decides which of them the
# constraints excuse.
proc skr_tie_driver {pin} {
  set net [get_nets -quiet -of_objects $pin]
  for {set depth 0} {$depth < 32 && $net ne ""} {incr depth} {
    set driver [get_pins -quiet -of_objects $net -filter "direction == output"]
    if {[llength $driver] != 1} { return "" }
    set cell [get_cells -of_objects $driver]
    set master [[ord::get_db] findMaster [get_property $cell ref_name]]
    if {$master eq "NULL"} { return "" }
    if {[$master getType] in {CORE_TIEHIGH CORE_TIELOW}} { return [get_full_name $driver] }
    set inputs [get_pins -quiet -of_objects $cell -filter "direction == input"]
    if {[llength $inputs] != 1} { return "" }
    set net [get_nets -quiet -of_objects $inputs]
  }
  return ""
}

set untimed_file [open $::env(REPORTS_DIR)/6_untimed.rpt w]
set untimed 0
foreach pin [concat [all_registers -data_pins] [all_outputs]] {
  if {[get_property $pin slack_max] < 1e29 && [get_property $pin slack_min] < 1e29} { continue }
  incr untimed
  set tie [skr_tie_driver $pin]
  if {$tie ne ""} {
    puts $untimed_file "[get_full_name $pin] tie $tie"
    continue
  }
  set starts {}
  foreach start [get_fanin -to $pin -startpoints_only -flat] {
    lappend starts [get_full_name $start]
  }
  puts $untimed_file "[get_full_name $pin] from [join $starts]"
}
close $untimed_file
puts $figures_file "untimed_endpoints $untimed"
close $figures_file
