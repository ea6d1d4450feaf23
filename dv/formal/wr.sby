# ============================================================================
# wr.sby : write engine and packer, k-induction
# ============================================================================

[tasks]
prove
pack

[options]
mode prove
depth 4

[engines]
smtbmc yices

[script]
prove: read_slang -D FDB_MAX_WIDTH=128 -D FDB_BAND=2 -D FDB_DEPTH_BITS=2 -D FDB_MESH_ROWS=8 -D FORMAL -D SYNTHESIS --top fdb_wr_fv fdb_pkg.sv fdb_back_pkg.sv fdb_fifo.sv fdb_ram_1r1w.sv fdb_wr_pack.sv fdb_wr.sv fdb_fv_start.sv fdb_wr_fv.sv
pack:  read_slang -D FDB_MAX_WIDTH=128 -D FDB_BAND=2 -D FDB_DEPTH_BITS=2 -D FDB_MESH_ROWS=8 -D FORMAL -D SYNTHESIS --top fdb_wr_pack_fv fdb_pkg.sv fdb_back_pkg.sv fdb_fifo.sv fdb_ram_1r1w.sv fdb_wr_pack.sv fdb_fv_start.sv fdb_wr_pack_fv.sv
prove: prep -top fdb_wr_fv
pack:  prep -top fdb_wr_pack_fv

# Free the packers' bursts and beat data
prove: flatten
prove: cutpoint fdb_wr_fv/w:u_dut.burst_valid fdb_wr_fv/w:u_dut.burst fdb_wr_fv/w:u_dut.beat_data
prove: opt_clean

[files]
fdb_fv_start.sv
../../rtl/common/fdb_pkg.sv
../../rtl/common/fdb_fifo.sv
../../rtl/common/fdb_ram_1r1w.sv
../../rtl/back/fdb_back_pkg.sv
../../rtl/back/fdb_wr_pack.sv
../../rtl/back/fdb_wr.sv
fdb_wr_fv.sv
fdb_wr_pack_fv.sv
