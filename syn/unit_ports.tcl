# PORT DELAYS IN FORCE
# Returns {input|output} -> port -> {min|max} -> delay for the port delays
# against clock_name, those with a reference pin if referenced is 1 and the
# others if 0. They are read back through write_sdc, so the classification of
# the ports stays in syn/skr_sift.sdc alone.
proc skr_port_delays {clock_name referenced} {
  set sdc_copy $::env(OBJECTS_DIR)/unit_ports_in.sdc
  write_sdc $sdc_copy
  set sdc_file [open $sdc_copy r]
  set lines [split [read $sdc_file] "\n"]
  close $sdc_file

  # A delay that holds for both bounds, or for one edge only, is written
  # without -min and -max, or with -rise or -fall. Edges of one bound must agree.
  set pattern {^set_(input|output)_delay (\S+) -clock \[get_clocks \{(\S+)\}\]( -rise| -fall)?( -min| -max)? -add_delay( -reference_pin \[get_pins \{.+\}\])? \[get_ports \{(.+)\}\]$}
  set delays [dict create]
  foreach line $lines {
    if {![string match {set_*put_delay *} $line]} { continue }
    if {![regexp $pattern $line -> direction delay clock edge bound reference ports]} {
      error "unit_ports.tcl: cannot read the port delay '$line'"
    }
    if {$clock ne $clock_name || ($reference ne "") != $referenced} { continue }
    set bounds [expr {$bound eq "" ? {min max} : [string range $bound 2 end]}]
    foreach port $ports {
      foreach bound $bounds {
        if {[dict exists $delays $direction $port $bound]
            && [dict get $delays $direction $port $bound] != $delay} {
          error "unit_ports.tcl: the edges of $port differ in their $bound delay"
        }
        dict set delays $direction $port $bound $delay
      }
    }
  }
  return $delays
}

# Returns the ports of one direction from the result of skr_port_delays.
proc skr_direction {delays direction} {
  if {[dict exists $delays $direction]} {
    return [dict get $delays $direction]
  }
  return {}
}

# INSERTION DELAY
# arrival_max_rise is the largest over the corners (WC) and arrival_min_rise
# the least (BC). Only flops count. A unit port leaves from a flop of the
# neighbour, and a RAM macro's clock pin can sit far earlier on the tree
# than any flop, which would pad every input for hold by the difference.
proc skr_insertion {} {
  set memories [dict create]
  foreach memory [get_cells -quiet -hierarchical -filter "is_memory"] {
    dict set memories [get_full_name $memory] 1
  }
  set latest_pin ""
  set earliest_pin ""
  set latest 0.0
  set earliest 1e30
  foreach pin [all_registers -clock_pins] {
    if {[dict exists $memories [get_full_name [get_cells -of_objects $pin]]]} { continue }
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
    error "unit_ports.tcl: no flop clock pin has an arrival"
  }
  return [list $latest_pin $latest $earliest_pin $earliest]
}

# CAPTURE CLOCK OF AN INPUT
# skr_net_capture returns the earliest clock pin, by its least arrival, of
# the flops and macros that a net reaches through logic, as {arrival pin},
# or an empty list where it reaches none. skr_capture_clocks maps every
# clocked cell to its earliest clock pin. Nets are walked in the database
# once each, and a clocked cell ends the walk. The database escapes the
# brackets of some instance names, and the timer's names do not.
proc skr_capture_clocks {} {
  set clocks [dict create]
  foreach pin [all_registers -clock_pins] {
    set arrival [get_property $pin arrival_min_rise]
    if {$arrival eq ""} { continue }
    set cell_name [get_full_name [get_cells -of_objects $pin]]
    if {![dict exists $clocks $cell_name] || $arrival < [lindex [dict get $clocks $cell_name] 0]} {
      dict set clocks $cell_name [list $arrival $pin]
    }
  }
  return $clocks
}

# The walk keeps its own stack, as logic cones are deeper than the
# interpreter's nesting limit. A net is entered once to stack the nets its
# logic drives and left once they are all known.
proc skr_net_capture {start_net} {
  global skr_capture_clocks skr_net_captures
  set stack [list [list $start_net 0]]
  while {[llength $stack] > 0} {
    lassign [lindex $stack end] net entered
    set net_name [$net getName]
    if {!$entered} {
      if {[dict exists $skr_net_captures $net_name]} {
        set stack [lrange $stack 0 end-1]
        continue
      }
      dict set skr_net_captures $net_name {}
      lset stack end 1 1
      foreach iterm [$net getITerms] {
        if {![$iterm isInputSignal]} { continue }
        set inst [$iterm getInst]
        if {[dict exists $skr_capture_clocks [string map {\\ {}} [$inst getName]]]} { continue }
        foreach output [$inst getITerms] {
          if {![$output isOutputSignal] || [$output getNet] eq "NULL"} { continue }
          if {![dict exists $skr_net_captures [[$output getNet] getName]]} {
            lappend stack [list [$output getNet] 0]
          }
        }
      }
      continue
    }

    set stack [lrange $stack 0 end-1]
    set best {}
    foreach iterm [$net getITerms] {
      if {![$iterm isInputSignal]} { continue }
      set inst [$iterm getInst]
      set inst_name [string map {\\ {}} [$inst getName]]
      if {[dict exists $skr_capture_clocks $inst_name]} {
        set found [list [dict get $skr_capture_clocks $inst_name]]
      } else {
        set found {}
        foreach output [$inst getITerms] {
          if {![$output isOutputSignal] || [$output getNet] eq "NULL"} { continue }
          lappend found [dict get $skr_net_captures [[$output getNet] getName]]
        }
      }
      foreach reached $found {
        if {$reached ne "" && ($best eq "" || [lindex $reached 0] < [lindex $best 0])} {
          set best $reached
        }
      }
    }
    dict set skr_net_captures $net_name $best
  }
  return [dict get $skr_net_captures [$start_net getName]]
}

proc skr_capture_pin {port_name} {
  set bterm [[ord::get_db_block] findBTerm $port_name]
  if {$bterm eq "NULL" || [$bterm getNet] eq "NULL"} { return {} }
  return [skr_net_capture [$bterm getNet]]
}

# UNIT PORT TIMING
# Inputs are launched from the clock pin of the latest flop for setup. For
# hold each input is launched from the earliest clock pin that captures it,
# because the skew limit holds between the neighbour's flop and that pin,
# and the earliest flop of the whole unit would add the skew inside this
# unit's own tree to the limit. Where that pin is a macro's, clocked ahead of
# every flop, the earliest flop is kept, as the neighbour's outputs leave
# from flops at this unit's own insertion. A reference pin gives its own
# arrival at each corner, where one latency would launch hold checks at WC
# from the BC least and pad every input by the spread between the corners.
# The clock is clk, because the source latency of unit_clk would be added to
# the pin's arrival.
#
# The reference pin of an output delay is not honoured, so unit_clk takes the
# latest insertion as a source latency (without -source it would be dropped
# once clocks are propagated). A latency range would capture every setup
# check at the least, so one value is set and every min delay is raised by
# the spread instead, which captures hold checks at the least insertion.
#
# inputs and outputs map each port to its delays as they were before any
# latency, input_clock names the clock of those input delays, and report
# names the file that keeps the insertion measured. Each bound given is taken
# off for input_clock first, because one with another reference pin would
# stay in force beside the new one. A bound that is not given is left alone,
# as the gated inputs keep an engine min delay against clk.
proc skr_time_unit_ports {inputs input_clock outputs report} {
  lassign [skr_insertion] latest_pin latest earliest_pin earliest
  set spread [expr {$latest - $earliest}]

  global skr_capture_clocks skr_net_captures
  set skr_capture_clocks [skr_capture_clocks]
  set skr_net_captures [dict create]
  set captured 0
  set held 0
  dict for {port bounds} $inputs {
    set port_object [get_ports $port]
    if {[dict exists $bounds max]} {
      unset_input_delay -clock $input_clock -max $port_object
      set_input_delay -clock clk -max [dict get $bounds max] -reference_pin $latest_pin -add_delay $port_object
    }
    if {![dict exists $bounds min]} { continue }
    incr held
    lassign [skr_capture_pin $port] capture_arrival capture_pin
    if {$capture_pin eq "" || $capture_arrival <= $earliest} {
      set capture_pin $earliest_pin
    } else {
      incr captured
    }
    unset_input_delay -clock $input_clock -min $port_object
    set_input_delay -clock clk -min [dict get $bounds min] -reference_pin $capture_pin -add_delay $port_object
  }

  set_clock_latency -source $latest [get_clocks unit_clk]

  # A min delay given with -add_delay would leave the old one of the same
  # clock in force, so it is given without.
  dict for {port bounds} $outputs {
    set min_delay [expr {[dict get $bounds min] + $spread}]
    set_output_delay -clock unit_clk -min $min_delay [get_ports $port]
  }

  set report_file [open $report w]
  puts $report_file "insertion_max_ps $latest"
  puts $report_file "insertion_min_ps $earliest"
  close $report_file
  puts "unit ports: insertion [format %.1f $earliest] to [format %.1f $latest] ps,\
    setup from [get_full_name $latest_pin], hold of $captured of $held inputs\
    from a later capture pin, of the others from [get_full_name $earliest_pin]"
}

# Reads back the insertion that a report of skr_time_unit_ports keeps.
proc skr_read_insertion {report} {
  set report_file [open $report r]
  set figures [dict create]
  foreach line [split [string trim [read $report_file]] "\n"] {
    dict set figures [lindex $line 0] [lindex $line 1]
  }
  close $report_file
  return [list [dict get $figures insertion_max_ps] [dict get $figures insertion_min_ps]]
}
