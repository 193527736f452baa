proc fail {message} {
  puts stderr "synth.tcl: $message"
  exit 1
}

# ARGUMENTS
array set opt {sources {} lists {} libs {} macro_libs {} dont_use {} params {} threads 2}
foreach word $argv {
  set at [string first = $word]
  if {$at < 1} { fail "argument '$word' is not name=value" }
  set opt([string range $word 0 [expr {$at - 1}]]) [string range $word [expr {$at + 1}] end]
}
foreach name {top out sdc} {
  if {![info exists opt($name)] || $opt($name) eq ""} { fail "missing $name=" }
}
if {[llength $opt(libs)] == 0} { fail "no cell libraries given" }

proc read_list {path} {
  if {![file readable $path]} { fail "file list $path not found" }
  set dir [file dirname [file normalize $path]]
  set files {}
  set handle [open $path]
  foreach line [split [read $handle] \n] {
    set line [string trim $line]
    if {$line eq "" || [string match "#*" $line] || [string match "//*" $line]} { continue }
    if {[string match "-*" $line] || [string match "+*" $line]} { fail "$path: option '$line' is not handled" }
    set file [file join $dir $line]
    if {![file readable $file]} { fail "$path: $file not found" }
    lappend files $file
  }
  close $handle
  return $files
}

set sources {}
foreach file $opt(sources) {
  if {![file readable $file]} { fail "$file not found" }
  lappend sources $file
}
foreach list $opt(lists) {
  set sources [concat $sources [read_list $list]]
}
if {[llength $sources] == 0} { fail "no sources" }

# The sources are copied beside the results, so that the equivalence check
# reads the text that was synthesized even after the RTL moves on.
file mkdir $opt(out)/rtl
set copies {}
foreach file $sources {
  set copy [file join $opt(out) rtl [file tail $file]]
  if {[lsearch -exact $copies $copy] >= 0} { fail "two sources named [file tail $file]" }
  file copy -force $file $copy
  lappend copies $copy
}
set handle [open $opt(out)/sources.f w]
puts $handle [join $copies \n]
close $handle
set sources $copies
set_thread_count $opt(threads)

# LIBRARIES
# Standard cells come first because the first library sets the units.
foreach lib [concat $opt(libs) $opt(macro_libs)] {
  if {![file readable $lib]} { fail "library $lib not found" }
  read_liberty $lib
}
if {[llength $opt(dont_use)] > 0} {
  set_dont_use -quiet $opt(dont_use)
}

# DESIGN
set read_args [list -top $opt(top) -ignore_assertions]
foreach param $opt(params) {
  lappend read_args -parameter $param
}
read_rtl {*}$read_args {*}$sources

set_reset_inputs i_rst_n
set_design_rules -same_polarity
read_sdc $opt(sdc)

synthesize -stages $opt(out)/stages

# REPORTS
report_results > $opt(out)/results.rpt
report_checks -path_count 10 -group_path_count 10 -digits 1 > $opt(out)/paths.rpt
report_estimate -path_count 4 > $opt(out)/estimate.rpt
report_cell_usage -flat > $opt(out)/cells.rpt
report_design_area > $opt(out)/area.rpt
report_memories > $opt(out)/memories.rpt

set slack [worst_slack -max]
set tns [total_negative_slack -max]
set cells [llength [get_cells -hierarchical *]]
set macros [llength [get_cells -hierarchical -filter "is_macro == true" *]]

set handle [open $opt(out)/summary.txt w]
puts $handle "top $opt(top)"
puts $handle "params [join $opt(params) { }]"
puts $handle "period_ps [get_property [get_clocks clk] period]"
puts $handle "worst_slack_ps $slack"
puts $handle "total_negative_slack_ps $tns"
puts $handle "cells $cells"
puts $handle "macros $macros"
close $handle

write_netlist $opt(out)/$opt(top).v
