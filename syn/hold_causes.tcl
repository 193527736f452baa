source $::env(SCRIPTS_DIR)/load.tcl
load_design 6_final.odb 6_figures.sdc

# The hold repair names its buffers hold<N>. Each one is charged in equal
# shares to the endpoints it pads, found by following the net it drives
# through further hold buffers and, past any other cell, to the endpoints
# of its fanout. The hold that each endpoint missed before the repair is its
# slack at BC less the delay of the hold buffers on its path.
read_spef $::env(RESULTS_DIR)/6_final.spef
set block [ord::get_db_block]
set hold_buffers [dict create]
foreach inst [$block getInsts] {
  if {[regexp {^hold[0-9]+$} [$inst getName]]} {
    dict set hold_buffers [$inst getName] $inst
  }
}
if {[dict size $hold_buffers] == 0} {
  puts "hold causes: no hold buffer in the design"
}

proc skr_is_flop {inst} {
  return [regexp {^(DFF|SDF|DHL|DLL|ASYNC_DFF|ICG)} [[$inst getMaster] getName]]
}

proc skr_output_net {inst} {
  foreach iterm [$inst getITerms] {
    if {[$iterm isOutputSignal]} { return [$iterm getNet] }
  }
  return NULL
}

# Endpoints behind one hold buffer, as {kind name} pairs.
proc skr_buffer_endpoints {inst} {
  global hold_buffers block
  set endpoints {}
  set net [skr_output_net $inst]
  if {$net eq "NULL"} { return $endpoints }
  foreach bterm [$net getBTerms] {
    lappend endpoints [list port [$bterm getName]]
  }
  foreach iterm [$net getITerms] {
    if {![$iterm isInputSignal]} { continue }
    set sink [$iterm getInst]
    set pin_name "[$sink getName]/[[$iterm getMTerm] getName]"
    if {[dict exists $hold_buffers [$sink getName]]} {
      lappend endpoints {*}[skr_buffer_endpoints $sink]
    } elseif {[[$sink getMaster] isBlock]} {
      lappend endpoints [list macro $pin_name]
    } elseif {[skr_is_flop $sink]} {
      lappend endpoints [list flop $pin_name]
    } else {
      foreach end [get_fanout -from [get_pins $pin_name] -endpoints_only] {
        set end_name [get_full_name $end]
        if {[get_property $end is_port]} {
          if {[get_property $end direction] ne "output"} { continue }
          lappend endpoints [list port $end_name]
        } elseif {[[[$block findInst [get_name [get_cells -of_objects $end]]] getMaster] isBlock]} {
          lappend endpoints [list macro $end_name]
        } elseif {[get_property $end direction] eq "input" && ![get_property $end is_clock]} {
          lappend endpoints [list flop $end_name]
        }
      }
    }
  }
  return [lsort -unique $endpoints]
}

# Buffers whose output net feeds another hold buffer are counted with the
# chain they start, so every buffer is charged once.
set charge [dict create]
set kind_of [dict create]
set untraced 0
dict for {name inst} $hold_buffers {
  set endpoints [skr_buffer_endpoints $inst]
  if {[llength $endpoints] == 0} {
    incr untraced
    continue
  }
  set share [expr {1.0 / [llength $endpoints]}]
  foreach endpoint $endpoints {
    lassign $endpoint kind end_name
    dict set kind_of $end_name $kind
    if {![dict exists $charge $end_name]} { dict set charge $end_name 0.0 }
    dict set charge $end_name [expr {[dict get $charge $end_name] + $share}]
  }
}

# HOLD WITHOUT THE REPAIR
# For every padded endpoint, at BC: the clock skew from launch to capture
# (from the reference pin of an input, from the clock's root for an engine
# input), what the capture asks beyond its clock and the uncertainty, the
# input's min delay, and the delay of the path without the hold buffers.
proc skr_clock_arrival {pin} {
  set arrival [get_property $pin arrival_min_rise]
  if {$arrival eq ""} { error "hold causes: no clock arrival at [get_full_name $pin]" }
  return $arrival
}

proc skr_launch_pin {start} {
  set cell [get_cells -of_objects $start]
  set clocks [lmap pin [get_pins -of_objects $cell -filter "direction == input"] {
    expr {[get_property $pin is_clock] ? $pin : [continue]}
  }]
  foreach pin $clocks {
    if {[get_name $pin] eq "rclk"} { return $pin }
  }
  if {[llength $clocks] > 0} { return [lindex $clocks 0] }
  error "hold causes: no clock pin on [get_full_name $cell]"
}

set input_reference [dict create]
set engine_min [dict create]
set uncertainty ""
foreach line [split [exec cat $::env(RESULTS_DIR)/6_figures.sdc] "\n"] {
  if {[regexp {^set_clock_uncertainty (\S+) clk$} $line -> value]} {
    set uncertainty $value
  } elseif {[regexp {^set_input_delay (\S+) -clock \[get_clocks \{clk\}\] -min -add_delay -reference_pin \[get_pins \{(.+)\}\] \[get_ports \{(.+)\}\]$} \
      $line -> delay reference ports]} {
    foreach port $ports { dict set input_reference $port [list $delay $reference] }
  } elseif {[regexp {^set_input_delay (\S+) -clock \[get_clocks \{clk\}\] -min -add_delay \[get_ports \{(.+)\}\]$} \
      $line -> delay ports]} {
    foreach port $ports { dict set engine_min $port $delay }
  }
}

if {$uncertainty eq ""} { error "hold causes: no uncertainty of clk in 6_figures.sdc" }

set rows {}
dict for {end_name kind} $kind_of {
  if {$kind eq "port"} {
    set end_object [get_ports $end_name]
  } else {
    set end_object [get_pins $end_name]
  }
  set path [lindex [find_timing_paths -path_delay min -corner BC -to $end_object] 0]
  if {$path eq ""} { error "hold causes: no timed path to $end_name" }
  set start [get_property $path startpoint]
  set start_name [get_full_name $start]
  set points [get_property $path points]
  set start_arrival [get_property [lindex $points 0] arrival]
  set padding 0.0
  set previous $start_arrival
  foreach point [lrange $points 1 end] {
    set point_arrival [get_property $point arrival]
    set point_cell [get_name [get_cells -of_objects [get_property $point pin]]]
    if {[dict exists $hold_buffers $point_cell]} {
      set padding [expr {$padding + $point_arrival - $previous}]
    }
    set previous $point_arrival
  }
  set arrival [expr {[get_property $path arrival] - $padding}]
  set required [get_property $path required]

  if {[get_property $start is_port]} {
    if {[dict exists $input_reference $start_name]} {
      lassign [dict get $input_reference $start_name] min_delay reference
      set launch [skr_clock_arrival [get_pins $reference]]
      set from input
    } else {
      # An engine input is timed from the clock at its root.
      if {![dict exists $engine_min $start_name]} {
        error "hold causes: no min delay on $start_name"
      }
      set min_delay [dict get $engine_min $start_name]
      set launch 0.0
      set start_arrival $min_delay
      set from engine
    }
  } else {
    set min_delay 0.0
    set launch [skr_clock_arrival [skr_launch_pin $start]]
    set start_arrival $launch
    set from [expr {[[[$block findInst [get_name [get_cells -of_objects $start]]] getMaster] isBlock] ? "macro" : "flop"}]
  }
  if {$kind eq "port"} {
    set capture $launch
  } else {
    set capture [skr_clock_arrival [get_property $path endpoint_clock_pin]]
  }
  set skew [expr {$capture - $launch}]
  set hold [expr {$required - $capture - $uncertainty}]
  set delay [expr {$arrival - $start_arrival}]
  set plain_name [string map {\\ {}} $end_name]
  set group [regsub -all {\[[0-9]+\]} [regsub {/[A-Za-z_]+(\[[0-9]+\])?$} $plain_name {}] {[*]}]
  append group "/[regsub {\[[0-9]+\]$} [lindex [split $plain_name /] end] {}]"
  lappend rows [list "$from-$kind" $group [dict get $charge $end_name] \
    [expr {$required - $arrival}] $skew $hold [expr {-$min_delay}] $delay]
}

# REPORT
# Per class and per group of endpoints: the endpoints, the buffers charged
# to them, and the means of what each one missed and its parts. The parts
# add up to what was missed: skew + hold + uncertainty + min_delay - delay,
# where hold is the library's hold less the pessimism removed, and min_delay
# is the input's min delay with its sign turned.
proc skr_means {rows} {
  set sums {0 0 0 0 0 0}
  foreach row $rows {
    set sums [lmap sum $sums value [lrange $row 2 end] {expr {$sum + $value}}]
  }
  set count [llength $rows]
  return [concat [lindex $sums 0] [lmap sum [lrange $sums 1 end] {expr {$sum / $count}}]]
}

set report [open $::env(REPORTS_DIR)/6_hold_causes.rpt w]
puts $report "hold_buffers [dict size $hold_buffers]"
puts $report "untraced_buffers $untraced"
puts $report "uncertainty_ps $uncertainty"
puts $report ""
puts $report "hold missed at BC without the hold buffers, means over padded endpoints in ps"
set heading [format "%-13s %9s %8s %6s %7s %6s %6s %9s %6s" \
  class endpoints buffers share missed skew hold min_delay delay]
puts $report $heading
set total [expr {max(1, [dict size $hold_buffers])}]
foreach class [lsort -unique [lmap row $rows {lindex $row 0}]] {
  set members [lsearch -all -inline -index 0 $rows $class]
  lassign [skr_means $members] buffers missed skew hold min_delay delay
  puts $report [format "%-13s %9d %8.0f %5.1f%% %7.1f %6.1f %6.1f %9.1f %6.1f" $class [llength $members] \
    $buffers [expr {100.0 * $buffers / $total}] $missed $skew $hold $min_delay $delay]
}

puts $report ""
puts $report "groups of endpoints that take the most buffers"
puts $report "$heading  group"
set groups [dict create]
foreach row $rows {
  dict lappend groups [lrange $row 0 1] $row
}
set ranked {}
dict for {key members} $groups {
  lappend ranked [list $key [llength $members] [skr_means $members]]
}
foreach entry [lrange [lsort -real -decreasing -index {2 0} $ranked] 0 24] {
  lassign $entry key count means
  lassign $key class group
  lassign $means buffers missed skew hold min_delay delay
  puts $report [format "%-13s %9d %8.0f %5.1f%% %7.1f %6.1f %6.1f %9.1f %6.1f  %s" $class $count \
    $buffers [expr {100.0 * $buffers / $total}] $missed $skew $hold $min_delay $delay $group]
}
close $report
puts "hold causes: [dict size $hold_buffers] hold buffers over [llength $rows] endpoints"
