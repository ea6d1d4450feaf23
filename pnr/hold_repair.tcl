# ============================================================================
# hold_repair.tcl : earliest register as hold reference of each repair
# ============================================================================

source [file join [file dirname [info script]] unit_inputs.tcl]

# The stock steps after clock tree synthesis and after global routing repair
# timing through this helper, once their parasitics are estimated. The
# wrapper moves the reference of the unit inputs to the earliest register on
# those same parasitics just before the repair, and the SDC written after the
# step carries it on.
rename repair_timing_helper stock_repair_timing_helper

proc repair_timing_helper { args } {
  move_unit_input_reference
  stock_repair_timing_helper {*}$args
}
