// ============================================================================
// waivers.vlt : lint waivers, each with its reason
// ============================================================================

`verilator_config

// The package holds the formats of every unit, and a unit uses only some
lint_off -rule UNUSEDPARAM -file "*/fdb_pkg.sv"
