# Flop-to-flop paths of the whole engine that miss the clock, by a timing
# of the synthesized netlist without wires. Port delays play no part in
# these paths, so only the clock is given.
foreach lib $::env(CROSSING_LIBS) { read_liberty $lib }
read_verilog $::env(CROSSING_NETLIST)
link_design skr_sift

create_clock -name clk -period 1739 [get_ports i_clk]
set_clock_uncertainty 40 [get_clocks clk]

# UNIT OF AN INSTANCE
# The same rule as syn/unit_crossing.py: the first level of hierarchy, or the
# second inside the keypoint path, where generate blocks are passed by.
proc unit_of {name} {
  set parts [split [string map {\\ {}} $name] .]
  if {[llength $parts] == 1} { return top }
  set first [lindex $parts 0]
  if {$first ne "u_kp_path"} { return $first }
  foreach part [lrange $parts 1 end-1] {
    if {![string match g_* $part]} { return u_kp_path.$part }
  }
  return u_kp_path
}

# REGISTERS BY UNIT
foreach cell [get_cells *] { set units([unit_of [get_full_name $cell]]) 1 }
foreach pin [all_registers -clock_pins] {
  lappend clock_pins([unit_of [file dirname [get_full_name $pin]]]) $pin
}
foreach pin [all_registers -data_pins] {
  lappend data_pins([unit_of [file dirname [get_full_name $pin]]]) $pin
}

set report $::env(CROSSING_REPORT)
set handle [open $report w]
puts $handle "inside units, the worst failing path of every endpoint"
close $handle
report_checks -from [all_registers -clock_pins] -to [all_registers -data_pins] \
  -group_path_count 1000000 -endpoint_path_count 1 -slack_max 0 -format summary >> $report

# CROSSING PATHS
# Reconverging routes from one start flop count as paths of their own, so a
# path count per endpoint bounds the list. The report states it, and an
# endpoint that reaches it may hide further failing paths.
set paths_per_endpoint 1000
foreach unit [lsort [array names units]] {
  set handle [open $report a]
  if {![info exists clock_pins($unit)]} {
    if {$unit ne "top"} { puts $handle "start unit $unit: no register clock pins" }
    close $handle
    continue
  }
  set endpoints {}
  foreach other [array names data_pins] {
    if {$other ne $unit} { lappend endpoints {*}$data_pins($other) }
  }
  puts $handle "start unit $unit: [llength $clock_pins($unit)] register clock pins,\
    [llength $endpoints] endpoints outside it, $paths_per_endpoint paths per endpoint"
  close $handle
  report_checks -from $clock_pins($unit) -to $endpoints -unique_paths_to_endpoint \
    -group_path_count 100000000 -endpoint_path_count $paths_per_endpoint -slack_max 0 \
    -format summary >> $report
}

set handle [open $report a]
puts $handle "end of report"
close $handle
exit
