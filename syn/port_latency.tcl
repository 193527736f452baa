# UNIT PORT DELAYS
# The delays of the unit ports are read back from the constraints in force,
# so the classification of the ports stays in syn/skr_sift.sdc alone.
set sdc_copy $::env(OBJECTS_DIR)/port_latency_in.sdc
write_sdc $sdc_copy
set sdc_file [open $sdc_copy r]
set unit_delays [dict create]
foreach line [split [read $sdc_file] "\n"] {
  if {![string match {set_*_delay *unit_clk*} $line]} { continue }
  set pattern {^set_(input|output)_delay (\S+) -clock \[get_clocks \{unit_clk\}\] -(min|max) -add_delay \[get_ports \{(.+)\}\]$}
  if {![regexp $pattern $line -> direction delay bound ports]} {
    error "port_latency.tcl: cannot read the unit port delay '$line'"
  }
  foreach port $ports {
    dict set unit_delays $direction $port $bound $delay
  }
}
close $sdc_file

# INSERTION DELAY
# arrival_max_rise is the largest over the corners (WC) and arrival_min_rise
# the least (BC).
set latest_pin ""
set earliest_pin ""
set latest 0.0
set earliest 1e30
foreach pin [all_registers -clock_pins] {
  set late [get_property $pin arrival_max_rise]
  set early [get_property $pin arrival_min_rise]
  if {$late ne "" && $late > $latest} {
    set latest $late
    set latest_pin $pin
  }
  if {$early ne "" && $early < $earliest} {
    set earliest $early
    set earliest_pin $pin
  }
}
if {$latest_pin eq "" || $earliest_pin eq ""} {
  error "port_latency.tcl: no clocked pin has an arrival"
}
set spread [expr {$latest - $earliest}]

set figures_file [open $::env(REPORTS_DIR)/4_port_latency.rpt w]
puts $figures_file "insertion_max_ps [format %.1f $latest]"
puts $figures_file "insertion_min_ps [format %.1f $earliest]"
close $figures_file
puts "unit ports: insertion [format %.1f $earliest] to [format %.1f $latest] ps,\
  setup from [get_full_name $latest_pin], hold from [get_full_name $earliest_pin]"

# UNIT INPUTS
# Inputs are launched from the clock pin of the latest flop for setup and of
# the earliest flop for hold. A reference pin gives its own arrival at each
# corner, where one latency would launch hold checks at WC from the BC least
# and pad every input by the spread between the corners. The clock is clk,
# because the source latency of unit_clk would be added to the pin's arrival.
if {[dict exists $unit_delays input]} {
  dict for {port bounds} [dict get $unit_delays input] {
    set port_object [get_ports $port]
    unset_input_delay -clock unit_clk $port_object
    set_input_delay -clock clk -max [dict get $bounds max] -reference_pin $latest_pin $port_object
    set_input_delay -clock clk -min [dict get $bounds min] -reference_pin $earliest_pin -add_delay $port_object
  }
}

# UNIT OUTPUTS
# The reference pin of an output delay is not honoured, so unit_clk takes the
# latest insertion as a source latency (without -source it would be dropped
# now that clocks are propagated). A latency range would capture every setup
# check at the least, so one value is set and the hold side goes into the min
# delays: each is raised by the spread, which captures hold checks at the
# least insertion. With -add_delay the old value of the same clock would stay.
set_clock_latency -source $latest [get_clocks unit_clk]
if {[dict exists $unit_delays output]} {
  dict for {port bounds} [dict get $unit_delays output] {
    set min_delay [expr {[dict get $bounds min] + $spread}]
    set_output_delay -clock unit_clk -min $min_delay [get_ports $port]
  }
}

# TIMING REPAIR
# The flow repairs timing before this hook, so syn/config.mk skips that and
# the repair runs here on the port delays above.
repair_timing_helper
detailed_placement
check_placement -verbose
