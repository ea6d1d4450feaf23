# ============================================================================
# tband.sby : texture band footprints for two readers, k-induction
# ============================================================================

[tasks]
row64
row128

[options]
mode prove
depth 3

[engines]
smtbmc yices

[script]
row64:  read_slang -D FDB_MAX_WIDTH=64 -D FDB_BAND=2 -D FDB_DEPTH_BITS=2 -D FDB_MESH_ROWS=8 -D FORMAL -D SYNTHESIS --top fdb_tband_fv fdb_pkg.sv fdb_rev_pkg.sv fdb_ram_1r1w.sv fdb_tband.sv fdb_fv_start.sv fdb_tband_fv.sv
row128: read_slang -D FDB_MAX_WIDTH=128 -D FDB_BAND=8 -D FDB_DEPTH_BITS=2 -D FDB_MESH_ROWS=8 -D FORMAL -D SYNTHESIS --top fdb_tband_fv fdb_pkg.sv fdb_rev_pkg.sv fdb_ram_1r1w.sv fdb_tband.sv fdb_fv_start.sv fdb_tband_fv.sv
prep -top fdb_tband_fv

[files]
fdb_fv_start.sv
../../rtl/common/fdb_pkg.sv
../../rtl/common/fdb_ram_1r1w.sv
../../rtl/rev/fdb_rev_pkg.sv
../../rtl/rev/fdb_tband.sv
fdb_tband_fv.sv
