# ============================================================================
# unit_inputs.tcl : clock reference of the unit inputs' hold budget
# ============================================================================

# Minimum input delays that count from a register clock pin, as read back
# from the constraints in force: one list of delay, clock, reference pin and
# ports per line. A line of another form stops the step, so that no input is
# left out unseen.
proc unit_input_delays { sdc_file } {
  write_sdc -no_timestamp $sdc_file
  set delays {}
  set channel [open $sdc_file]
  while { [gets $channel line] >= 0 } {
    if { ![string match "set_input_delay *-reference_pin *" $line] } {
      continue
    }
    set form {^set_input_delay (\S+) -clock \[get_clocks \{([^\}]+)\}\] -min -add_delay -reference_pin \[get_pins \{([^\}]+)\}\] \[get_ports \{([^\}]+)\}\]$}
    if { ![regexp $form $line -> delay clock pin ports] } {
      close $channel
      error "input delay with a reference pin of unknown form: $line"
    }
    lappend delays [list $delay $clock $pin $ports]
  }
  close $channel
  return $delays
}

# Hold uncertainty of a clock as written to an SDC file
proc clock_hold_uncertainty { sdc_file clock } {
  set channel [open $sdc_file]
  set uncertainty ""
  while { [gets $channel line] >= 0 } {
    regexp "^set_clock_uncertainty -hold (\\S+) $clock\$" $line -> uncertainty
  }
  close $channel
  return $uncertainty
}

# Early arrival of the rising clock at a pin in one corner, empty if none
proc rising_clock_arrival { pin corner } {
  sta::redirect_string_begin
  report_arrival -scene $corner -digits 3 $pin
  set text [sta::redirect_string_end]
  if { [regexp {\^\) r ([-0-9.]+):} $text -> arrival] } {
    return $arrival
  }
  return ""
}

# Clock latency of every register clock pin, one list per corner of CORNERS
proc register_latencies { } {
  set latencies {}
  foreach pin [all_registers -edge_triggered -clock_pins] {
    set row {}
    foreach corner $::env(CORNERS) {
      lappend row [rising_clock_arrival $pin $corner]
    }
    if { "" ni $row } {
      lappend latencies [list $pin $row]
    }
  }
  if { [llength $latencies] == 0 } {
    error "no register clock pin with a rising clock arrival"
  }
  return $latencies
}

# Least and most latency of each corner, as lists by corner
proc latency_bounds { latencies } {
  set least [lindex $latencies 0 1]
  set most $least
  foreach entry $latencies {
    set index 0
    foreach value [lindex $entry 1] {
      lset least $index [expr { min([lindex $least $index], $value) }]
      lset most $index [expr { max([lindex $most $index], $value) }]
      incr index
    }
  }
  return [list $least $most]
}

# Lag of a pin's latencies behind the least of each corner, at its worst
proc worst_lag { row least } {
  set lag 0.0
  foreach value $row bound $least {
    set lag [expr { max($lag, $value - $bound) }]
  }
  return $lag
}

# ----------------------------------------------------------------------------
# Reference at the earliest register
# ----------------------------------------------------------------------------
# Moves the reference of every minimum input delay that has one to the
# register clock pin that lags least behind the earliest register of each
# corner, and prints the latencies that decided it.
proc move_unit_input_reference { } {
  set delays [unit_input_delays $::env(OBJECTS_DIR)/unit_inputs.sdc]
  if { [llength $delays] == 0 } {
    puts "Unit inputs: no minimum delay counts from a register"
    return
  }

  set latencies [register_latencies]
  lassign [latency_bounds $latencies] least most
  set chosen [lindex $latencies 0]
  foreach entry $latencies {
    if { [worst_lag [lindex $entry 1] $least] < [worst_lag [lindex $chosen 1] $least] } {
      set chosen $entry
    }
  }
  lassign $chosen pin row

  set groups [dict create]
  foreach delay $delays {
    lassign $delay value clock old_pin ports
    dict lappend groups [list $value $clock] {*}$ports
  }
  dict for {key ports} $groups {
    lassign $key value clock
    set port_objects [get_ports $ports]
    unset_input_delay -min -clock [get_clocks $clock] $port_objects
    set_input_delay -min $value -clock [get_clocks $clock] -reference_pin $pin $port_objects
  }

  set figures {}
  foreach corner $::env(CORNERS) value $row bound $least top $most {
    lappend figures [format "%s %.1f ps (registers %.1f to %.1f ps)" $corner $value $bound $top]
  }
  puts "Unit inputs: [llength $delays] minimum delays now count from [get_full_name $pin],\
    [join $figures {, }]"
}
