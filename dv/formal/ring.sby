# ============================================================================
# ring.sby : strip ring slots, releases and offers, k-induction
# ============================================================================

[tasks]
slots

[options]
mode prove
depth 4

[engines]
smtbmc bitwuzla

[script]
read_slang -D FDB_MAX_WIDTH=64 -D FDB_BAND=1 -D FDB_DEPTH_BITS=2 -D FDB_MESH_ROWS=8 -D FORMAL -D SYNTHESIS --top fdb_xfm_ring_fv fdb_pkg.sv fdb_xfm_pkg.sv fdb_xfm_ring.sv fdb_fv_start.sv fdb_xfm_ring_fv.sv
prep -top fdb_xfm_ring_fv

[files]
fdb_fv_start.sv
../../rtl/common/fdb_pkg.sv
../../rtl/xfm/fdb_xfm_pkg.sv
../../rtl/xfm/fdb_xfm_ring.sv
fdb_xfm_ring_fv.sv
