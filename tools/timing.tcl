# ============================================================================
# timing.tcl : gatesyn timing of a synthesized netlist
# ============================================================================

# Times the netlist of synth.tcl with the pin models of every macro and black
# box, and writes the summary line of the run. Settings as for synth.tcl, plus
# SYN_BUILD and SYN_BOX_LIB (empty without black boxes).

source [file join [file dirname [info script]] syn_common.tcl]

set out     $env(SYN_OUT)
set top     $env(SYN_TOP)

# ----------------------------------------------------------------------------
# Netlist
# ----------------------------------------------------------------------------
foreach lib [concat $env(SYN_LIBS) $env(SYN_BOX_LIB)] {
  read_liberty $lib
}
read_verilog $out/netlist.v
link_design -as_written $top
read_sdc $env(SYN_SDC)

# ----------------------------------------------------------------------------
# Reports
# ----------------------------------------------------------------------------
report_checks -path_count 20                 > $out/timing_paths.rpt
report_checks -path_count 200 -format end    > $out/timing_ends.rpt
report_design_area                           > $out/area.rpt
report_cell_usage -flat                      > $out/cells.rpt

set wns [worst_slack -max]
set tns [total_negative_slack -max]

# A run without a timed path or without its reports has failed.
if {$wns >= 1e29} {
  puts stderr "timing: no timed path in $top"
  exit 1
}
foreach report {timing_paths.rpt timing_ends.rpt area.rpt cells.rpt} {
  if {![file exists $out/$report] || [file size $out/$report] == 0} {
    puts stderr "timing: report $report is missing"
    exit 1
  }
}

# ----------------------------------------------------------------------------
# Summary
# ----------------------------------------------------------------------------
set paths [syn_read $out/timing_paths.rpt]
if {![regexp {Endpoint (\S+), slack (\S+)\s+Startpoint (\S+),} $paths -> endpoint slack startpoint]} {
  puts stderr "timing: worst path not found in timing_paths.rpt"
  exit 1
}

set area_text [syn_read $out/area.rpt]
if {![regexp {([0-9]+\.?[0-9]*)} $area_text -> area]} {
  puts stderr "timing: area not found in area.rpt"
  exit 1
}
set cells [syn_cell_count $out/cells.rpt]
if {$cells < 0} {
  puts stderr "timing: cell count not found in cells.rpt"
  exit 1
}

set summary [open $out/summary.txt w]
puts $summary [format "%-12s %-8s %8d %12.1f %10.1f %12.1f  %s -> %s" \
  $top $env(SYN_BUILD) $cells $area $wns $tns $startpoint $endpoint]
close $summary
puts [syn_read $out/summary.txt]
