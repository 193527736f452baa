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

# Signal nets with more than one pin and no wire were left unrouted.
set unrouted 0
foreach net [$block getNets] {
  if {[$net getSigType] in {POWER GROUND}} { continue }
  if {[llength [$net getITerms]] + [llength [$net getBTerms]] < 2} { continue }
  if {[$net getWire] eq "NULL"} { incr unrouted }
}
puts $figures_file "unrouted_nets $unrouted"

# SLACK AT EACH CORNER
foreach corner {WC BC} {
  puts $figures_file "setup_slack_ps_$corner [format %.1f [worst_slack -max -corner $corner]]"
  puts $figures_file "hold_slack_ps_$corner [format %.1f [worst_slack -min -corner $corner]]"
}
close $figures_file
