# ============================================================================
# synth.tcl : gatesyn synthesis of one unit or the top
# ============================================================================

# Settings come from the environment (tools/tools.mk sets them):
#   SYN_TOP SYN_FILELISTS SYN_FILES SYN_DEFINES SYN_LIBS SYN_SDC
#   SYN_DONT_USE SYN_BLACKBOXES SYN_THREADS SYN_OUT
# and, where set to 1, SYN_STAGES for the equivalence checker's hints.

source [file join [file dirname [info script]] syn_common.tcl]

set out     $env(SYN_OUT)
set top     $env(SYN_TOP)

# ----------------------------------------------------------------------------
# Libraries and sources
# ----------------------------------------------------------------------------
foreach lib $env(SYN_LIBS) {
  read_liberty $lib
}
if {[string trim $env(SYN_DONT_USE)] ne ""} {
  set_dont_use $env(SYN_DONT_USE)
}

set rtl_options [list -top $top -ignore_assertions]
foreach define $env(SYN_DEFINES) {
  lappend rtl_options -define $define
}
foreach box $env(SYN_BLACKBOXES) {
  lappend rtl_options -blackbox $box
}
if {[llength $env(SYN_BLACKBOXES)] > 0} {
  lappend rtl_options -boxes_by_parameters
}
read_rtl {*}$rtl_options {*}[syn_source_files $env(SYN_FILELISTS) $env(SYN_FILES)]

set_design_rules -same_polarity
set_thread_count $env(SYN_THREADS)
read_sdc $env(SYN_SDC)

# ----------------------------------------------------------------------------
# Build and reports
# ----------------------------------------------------------------------------
set build_options {}
if {[info exists env(SYN_STAGES)] && $env(SYN_STAGES) eq "1"} {
  lappend build_options -stages $out/stages
}
synthesize {*}$build_options

report_results                  > $out/synth_results.rpt
report_estimate -path_count 4   > $out/synth_estimate.rpt
report_cell_usage -flat         > $out/synth_cells.rpt
write_netlist $out/netlist.v
