# ============================================================================
# hold.sby : filtered depth ring and row releases, k-induction
# ============================================================================

[tasks]
ring
release

[options]
mode prove
ring: depth 3
release: depth 3

[engines]
smtbmc yices

[script]
ring:    read_slang -D FDB_MAX_WIDTH=64 -D FDB_BAND=1 -D FDB_DEPTH_BITS=2 -D FDB_MESH_ROWS=8 -D FORMAL -D SYNTHESIS --top fdb_zring_fv fdb_pkg.sv fdb_ram_1r1w.sv fdb_zring.sv fdb_fv_start.sv fdb_zring_fv.sv
release: read_slang -D FDB_MAX_WIDTH=64 -D FDB_BAND=1 -D FDB_DEPTH_BITS=2 -D FDB_MESH_ROWS=8 -D FORMAL -D SYNTHESIS --top fdb_rev_rel_fv fdb_pkg.sv fdb_rev_pkg.sv fdb_rev_rel.sv fdb_fv_start.sv fdb_rev_rel_fv.sv
ring:    prep -top fdb_zring_fv
release: prep -top fdb_rev_rel_fv

[files]
fdb_fv_start.sv
../../rtl/common/fdb_pkg.sv
../../rtl/common/fdb_ram_1r1w.sv
../../rtl/rev/fdb_rev_pkg.sv
../../rtl/rev/fdb_zring.sv
../../rtl/rev/fdb_rev_rel.sv
fdb_zring_fv.sv
fdb_rev_rel_fv.sv
