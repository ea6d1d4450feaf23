// ============================================================================
// split.vlt : Verilator variable splitting of the prefix adder
// ============================================================================

`verilator_config

// Each step of the adder tree reads only the step before it, but held in one
// array the tree looks like a combinational loop. Verilator then untangles it
// again in every instance, which took half of each build of the whole design.
split_var -module "fdb_add" -var "group_gen"
split_var -module "fdb_add" -var "group_prop"
