source [file join [file dirname [info script]] unit_ports.tcl]

# UNIT PORTS AT THE CLOCK TREE
set unit_delays [skr_port_delays unit_clk 0]
skr_time_unit_ports [skr_direction $unit_delays input] unit_clk [skr_direction $unit_delays output] \
  $::env(REPORTS_DIR)/4_port_latency.rpt

# TIMING REPAIR
# The flow repairs timing before this hook, so syn/config.mk skips that and
# the repair runs here on the port delays above. syn/config.mk may raise the
# cap on the buffers that its hold repair adds. A cap that is given stops
# the stage with an error once reached, so it is made to warn, as the
# default one does, and the repair after global routing goes on from there.
set hold_args {}
if {[info exists ::env(SKR_HOLD_BUFFER_PERCENT)] && $::env(SKR_HOLD_BUFFER_PERCENT) ne ""} {
  lappend hold_args -max_buffer_percent $::env(SKR_HOLD_BUFFER_PERCENT) -warn_on_max_buffer_count
}
repair_timing_helper {*}$hold_args
detailed_placement
check_placement -verbose
