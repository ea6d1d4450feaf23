`verilator_config
// The testbench keeps its reference state in blocking assignments on the
// falling edge.
lint_off -rule BLKSEQ -file "*dv/unit/xring/*"
// Package constants and functions of the other units
lint_off -rule UNUSEDPARAM -file "*rtl/common/*"
lint_off -rule UNUSEDPARAM -file "*rtl/xfm/fdb_xfm_pkg.sv"
lint_off -rule UNUSEDSIGNAL -file "*rtl/common/fdb_pkg.sv"
// Job fields and pose words the testbench drives but does not read back
lint_off -rule UNUSEDSIGNAL -file "*dv/unit/xring/*"
