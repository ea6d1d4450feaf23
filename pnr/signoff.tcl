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

close $report
