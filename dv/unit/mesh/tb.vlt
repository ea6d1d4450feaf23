`verilator_config
// Testbench models keep their bookkeeping in blocking assignments inside
// clocked blocks, and several blocks count into one checks tally.
lint_off -rule BLKSEQ -file "*dv/unit/*"
lint_off -rule MULTIDRIVENPROC -file "*dv/unit/*"
// A whole bank_t is cleared with '0, which Verilator flags as a wide replication.
lint_off -rule WIDTHCONCAT -file "*dv/unit/*"
// Package constants that a single unit does not use, and wrapper parameters
// of RAM build styles that a unit test does not select.
lint_off -rule UNUSEDPARAM -file "*rtl/common/*"
// Integer indices of the model use only their low bits as array indices.
lint_off -rule UNUSEDSIGNAL -file "*dv/unit/*"
// The reference package and the testbench each hold a class of their own.
lint_off -rule DECLFILENAME -file "*dv/unit/mesh/*"
