# ============================================================================
# signoff.tcl : routed nets and slack by corner of the final layout
# ============================================================================

set report [open $::env(REPORTS_DIR)/6_signoff.rpt w]

# ----------------------------------------------------------------------------
# Routing
# ----------------------------------------------------------------------------
set signal_nets 0
set routed_nets 0
foreach net [[ord::get_db_block] getNets] {
  if {[$net isSpecial] || [$net getSigType] in {POWER GROUND}} {
    continue
  }
  if {[llength [$net getITerms]] + [llength [$net getBTerms]] < 2} {
    continue
  }
  incr signal_nets
  if {[$net getWire] ne "NULL"} {
    incr routed_nets
  }
}
puts $report "signal_nets $signal_nets"
puts $report "routed_nets $routed_nets"
puts $report "design_routed [design_is_routed]"

# ----------------------------------------------------------------------------
# Slack by corner
# ----------------------------------------------------------------------------
foreach clock [all_clocks] {
  puts $report [format "clock %s %.1f" [get_name $clock] [get_property $clock period]]
}
foreach corner $::env(CORNERS) {
  puts $report [format "corner %s setup_wns %.1f setup_tns %.1f hold_wns %.1f hold_tns %.1f" \
    $corner \
    [worst_slack -max -corner $corner] [total_negative_slack -max -corner $corner] \
    [worst_slack -min -corner $corner] [total_negative_slack -min -corner $corner]]
}

# ----------------------------------------------------------------------------
# Hold reference of the unit inputs
# ----------------------------------------------------------------------------
source [file join [file dirname [info script]] unit_inputs.tcl]

set sdc_file $::env(REPORTS_DIR)/6_signoff.sdc
set delays [unit_input_delays $sdc_file]
set references [lsort -unique [lmap delay $delays { lindex $delay 2 }]]
set inputs 0
foreach delay $delays {
  incr inputs [llength [lindex $delay 3]]
}
puts $report "unit_inputs $inputs references [llength $references]"
puts $report "hold_uncertainty [clock_hold_uncertainty $sdc_file i_clk]"

lassign [latency_bounds [register_latencies]] least most
foreach corner $::env(CORNERS) bound $least top $most {
  puts $report [format "register_latency %s least %.1f most %.1f" $corner $bound $top]
}
foreach name $references {
  foreach corner $::env(CORNERS) {
    set arrival [rising_clock_arrival [get_pins $name] $corner]
    puts $report [format "reference_latency %s %s %s" $corner \
      [expr { $arrival eq "" ? "none" : [format %.1f $arrival] }] $name]
  }
}

close $report
