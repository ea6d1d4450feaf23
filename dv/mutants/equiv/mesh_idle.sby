# ============================================================================
# mesh_idle.sby : mesh check idle read only when drained, by k-induction
# ============================================================================

[tasks]
small
default

[options]
mode prove
depth 8

[engines]
smtbmc bitwuzla

[script]
small: read_slang -D FDB_MAX_WIDTH=256 -D FDB_BAND=8 -D FDB_DEPTH_BITS=8 -D FDB_MESH_ROWS=16 -D FORMAL -D SYNTHESIS --top fdb_mesh_idle_fv fdb_pkg.sv fdb_ram_1r1w.sv fdb_fifo.sv fdb_add.sv fdb_mul.sv fdb_mesh_pkg.sv fdb_mesh_load.sv fdb_mesh_col.sv fdb_mesh_check.sv fdb_mesh.sv fdb_fv_start.sv fdb_mesh_idle_fv.sv
default: read_slang -D FDB_MAX_WIDTH=2048 -D FDB_BAND=32 -D FDB_DEPTH_BITS=12 -D FDB_MESH_ROWS=32 -D FORMAL -D SYNTHESIS --top fdb_mesh_idle_fv fdb_pkg.sv fdb_ram_1r1w.sv fdb_fifo.sv fdb_add.sv fdb_mul.sv fdb_mesh_pkg.sv fdb_mesh_load.sv fdb_mesh_col.sv fdb_mesh_check.sv fdb_mesh.sv fdb_fv_start.sv fdb_mesh_idle_fv.sv
prep -top fdb_mesh_idle_fv
flatten
techmap t:$shiftx
setundef -anyseq
opt -fast

[files]
src/fdb_pkg.sv
src/fdb_ram_1r1w.sv
src/fdb_fifo.sv
src/fdb_add.sv
src/fdb_mul.sv
src/fdb_mesh_pkg.sv
src/fdb_mesh_load.sv
src/fdb_mesh_col.sv
src/fdb_mesh_check.sv
src/fdb_mesh.sv
src/fdb_fv_start.sv
src/fdb_mesh_idle_fv.sv
