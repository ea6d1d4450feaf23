# ============================================================================
# ztest.sby : z-test with forwarding, proof by k-induction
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
row64:  read_slang -D FDB_MAX_WIDTH=64 -D FDB_BAND=1 -D FDB_DEPTH_BITS=2 -D FDB_MESH_ROWS=8 -D FORMAL -D SYNTHESIS --top fdb_fwd_fv fdb_pkg.sv fdb_fifo.sv fdb_add.sv fdb_mul.sv fdb_recip.sv fdb_proj.sv fdb_fwd.sv fdb_fv_start.sv fdb_fwd_fv.sv
row128: read_slang -D FDB_MAX_WIDTH=128 -D FDB_BAND=2 -D FDB_DEPTH_BITS=2 -D FDB_MESH_ROWS=8 -D FORMAL -D SYNTHESIS --top fdb_fwd_fv fdb_pkg.sv fdb_fifo.sv fdb_add.sv fdb_mul.sv fdb_recip.sv fdb_proj.sv fdb_fwd.sv fdb_fv_start.sv fdb_fwd_fv.sv
prep -top fdb_fwd_fv
flatten

# Free the z-test request so that every request stream is covered
cutpoint fdb_fwd_fv/w:u_dut.op_b
opt_clean

# Out-of-range part selects become free values, never constants
techmap t:$shiftx
setundef -anyseq
opt -fast

[files]
fdb_fv_start.sv
../../rtl/common/fdb_pkg.sv
../../rtl/common/fdb_fifo.sv
../../rtl/common/fdb_add.sv
../../rtl/common/fdb_mul.sv
../../rtl/fwd/fdb_recip.sv
../../rtl/fwd/fdb_proj.sv
../../rtl/fwd/fdb_fwd.sv
fdb_fwd_fv.sv
