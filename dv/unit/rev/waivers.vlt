// ============================================================================
// waivers.vlt : lint waivers of the reverse warper testbench
// ============================================================================

`verilator_config

// strip_of_row reads two fields of the job it is given, and the warper keeps
// those fields in registers of its own instead of calling it
lint_off -rule UNUSEDSIGNAL -file "*/fdb_pkg.sv" -match "*'job'*"
