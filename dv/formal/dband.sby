# ============================================================================
# dband.sby : band grant bound and warper slot window, k-induction
# ============================================================================

[tasks]
row128
row256

[options]
mode prove
depth 3

[engines]
smtbmc yices

[script]
row128: read_slang -D FDB_MAX_WIDTH=128 -D FDB_BAND=2 -D FDB_DEPTH_BITS=2 -D FDB_MESH_ROWS=8 -D FORMAL -D SYNTHESIS --top fdb_dband_fv fdb_pkg.sv fdb_fifo.sv fdb_add.sv fdb_mul.sv fdb_recip.sv fdb_proj.sv fdb_fwd.sv fdb_ram_1r1w.sv fdb_dband.sv fdb_fv_start.sv fdb_dband_fv.sv
row256: read_slang -D FDB_MAX_WIDTH=256 -D FDB_BAND=4 -D FDB_DEPTH_BITS=2 -D FDB_MESH_ROWS=8 -D FORMAL -D SYNTHESIS --top fdb_dband_fv fdb_pkg.sv fdb_fifo.sv fdb_add.sv fdb_mul.sv fdb_recip.sv fdb_proj.sv fdb_fwd.sv fdb_ram_1r1w.sv fdb_dband.sv fdb_fv_start.sv fdb_dband_fv.sv
prep -top fdb_dband_fv
flatten

# Free the pixel stage of the warper so that every target row, column and
# code and strip tag reach the band checks
cutpoint fdb_dband_fv/w:u_fwd.a_valid_r fdb_dband_fv/w:u_fwd.a_bank_r fdb_dband_fv/w:u_fwd.a_last_r fdb_dband_fv/w:u_fwd.a_live_r
cutpoint fdb_dband_fv/w:u_fwd.a_tx_r fdb_dband_fv/w:u_fwd.a_ty_r fdb_dband_fv/w:u_fwd.a_code_r fdb_dband_fv/w:u_fwd.a_row_r
cutpoint fdb_dband_fv/w:u_fwd.a_strip_r
opt_clean

techmap t:$shiftx
setundef -anyseq
opt -fast

[files]
fdb_fv_start.sv
../../rtl/common/fdb_pkg.sv
../../rtl/common/fdb_fifo.sv
../../rtl/common/fdb_add.sv
../../rtl/common/fdb_mul.sv
../../rtl/common/fdb_ram_1r1w.sv
../../rtl/fwd/fdb_recip.sv
../../rtl/fwd/fdb_proj.sv
../../rtl/fwd/fdb_fwd.sv
../../rtl/fwd/fdb_dband.sv
fdb_dband_fv.sv
