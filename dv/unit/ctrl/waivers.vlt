// ============================================================================
// waivers.vlt : control unit testbench lint waivers
// ============================================================================

`verilator_config

// Whole table banks are cleared with a fill far wider than the default limit
lint_off -rule WIDTHCONCAT -file "*/tb_fdb_ctrl.sv"

// The saturation test forces the counters, which is a second writer
lint_off -rule MULTIDRIVEN -file "*/fdb_ctrl.sv" -match "*count_r*"

// The package's strip_of_row reads only the strip fields of its job argument
lint_off -rule UNUSEDSIGNAL -file "*/fdb_pkg.sv" -match "*'job'*"
