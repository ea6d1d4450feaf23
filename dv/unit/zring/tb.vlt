`verilator_config
// Testbench models keep their bookkeeping in blocking assignments inside
// clocked blocks.
lint_off -rule BLKSEQ -file "*dv/unit/zring/*"
// Package constants that the ring does not use
lint_off -rule UNUSEDPARAM -file "*rtl/common/*"
// Integer indices of the model use only their low bits.
lint_off -rule UNUSEDSIGNAL -file "*dv/unit/zring/*"
