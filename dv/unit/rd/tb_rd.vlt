`verilator_config
// The shared package defines constants for every unit, most unused here.
lint_off -rule UNUSEDPARAM -file "*/fdb_pkg.sv"
// Testbench models keep their state in blocking variables of clocked processes.
lint_off -rule BLKSEQ -file "*dv/unit/rd/tb_*.sv"
// Integer indices and decode outputs of the models use only some of their bits.
lint_off -rule UNUSEDSIGNAL -file "*dv/unit/rd/tb_*.sv"
// A table bank is wider than the replication limit when it is cleared.
lint_off -rule WIDTHCONCAT -file "*dv/unit/rd/tb_fdb_rd.sv"
// The strip lookup of the shared package reads only the strip fields of its job.
lint_off -rule UNUSEDSIGNAL -file "*/fdb_pkg.sv" -match "*'job'*"
