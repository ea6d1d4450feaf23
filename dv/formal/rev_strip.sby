# ============================================================================
# rev_strip.sby : strips of a reverse warper's held window, three builds
# ============================================================================

[tasks]
default
layout
middle

[options]
mode prove
depth 1

[engines]
smtbmc yices

[script]
default: read_slang -D FDB_MAX_WIDTH=2048 -D FDB_BAND=32 -D FDB_DEPTH_BITS=12 -D FDB_MESH_ROWS=32 -D FORMAL -D SYNTHESIS --top fdb_rev_strip_fv fdb_pkg.sv fdb_rev_pkg.sv fdb_rev_strip_fv.sv
layout:  read_slang -D FDB_MAX_WIDTH=512 -D FDB_BAND=8 -D FDB_DEPTH_BITS=12 -D FDB_MESH_ROWS=8 -D FORMAL -D SYNTHESIS --top fdb_rev_strip_fv fdb_pkg.sv fdb_rev_pkg.sv fdb_rev_strip_fv.sv
middle:  read_slang -D FDB_MAX_WIDTH=1024 -D FDB_BAND=16 -D FDB_DEPTH_BITS=12 -D FDB_MESH_ROWS=24 -D FORMAL -D SYNTHESIS --top fdb_rev_strip_fv fdb_pkg.sv fdb_rev_pkg.sv fdb_rev_strip_fv.sv
prep -top fdb_rev_strip_fv

[files]
../../rtl/common/fdb_pkg.sv
../../rtl/rev/fdb_rev_pkg.sv
fdb_rev_strip_fv.sv
