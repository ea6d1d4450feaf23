`verilator_config
// The shared packages define constants for every unit, and a unit testbench
// builds only part of the design.
lint_off -rule UNUSEDPARAM -file "*rtl/common/fdb_pkg.sv"
lint_off -rule UNUSEDPARAM -file "*rtl/xfm/fdb_xfm_pkg.sv"
lint_off -rule UNUSEDPARAM -file "*rtl/xfm/fdb_xfm_rom_pkg.sv"
// strip_of_row reads only the strip fields of its job argument
lint_off -rule UNUSEDSIGNAL -file "*rtl/common/fdb_pkg.sv" -match "*'job'*"
