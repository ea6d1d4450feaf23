# ============================================================================
# rd.sby : read engine IDs and reorder buffer at 4 and 8 IDs
# ============================================================================

[tasks]
ids4
ids8

[options]
mode prove
depth 1

[engines]
smtbmc bitwuzla

[script]
ids4: read_slang -D FDB_MAX_WIDTH=256 -D FDB_BAND=1 -D FDB_DEPTH_BITS=2 -D FDB_MESH_ROWS=8 -D FORMAL -D SYNTHESIS -G IDS=4 --top fdb_rd_fv fdb_pkg.sv fdb_ram_1r1w.sv fdb_fifo.sv fdb_rd_dfifo.sv fdb_rd_stream.sv fdb_rd_pose.sv fdb_rd.sv fdb_fv_start.sv fdb_rd_fv.sv
ids8: read_slang -D FDB_MAX_WIDTH=256 -D FDB_BAND=1 -D FDB_DEPTH_BITS=2 -D FDB_MESH_ROWS=8 -D FORMAL -D SYNTHESIS -G IDS=8 --top fdb_rd_fv fdb_pkg.sv fdb_ram_1r1w.sv fdb_fifo.sv fdb_rd_dfifo.sv fdb_rd_stream.sv fdb_rd_pose.sv fdb_rd.sv fdb_fv_start.sv fdb_rd_fv.sv
prep -top fdb_rd_fv
flatten

# Free the streams and the depth FIFO space, so that any stream may win any
# cycle with any burst length and word block
cutpoint fdb_rd_fv/w:u_dut.eligible fdb_rd_fv/w:u_dut.stream_last_beat fdb_rd_fv/w:u_dut.stream_block
cutpoint fdb_rd_fv/w:u_dut.stream_addr fdb_rd_fv/w:u_dut.stream_ring fdb_rd_fv/w:u_dut.stream_row_end fdb_rd_fv/w:u_dut.stream_bank
opt_clean

# Map the ID tables to registers, because the SMT-LIB writer reports a logic
# loop through their memories otherwise
memory_map fdb_rd_fv/u_dut.id_lower_r fdb_rd_fv/u_dut.id_upper_r

techmap t:$shiftx
setundef -anyseq
opt -fast

[files]
fdb_fv_start.sv
../../rtl/common/fdb_pkg.sv
../../rtl/common/fdb_ram_1r1w.sv
../../rtl/common/fdb_fifo.sv
../../rtl/rd/fdb_rd_dfifo.sv
../../rtl/rd/fdb_rd_stream.sv
../../rtl/rd/fdb_rd_pose.sv
../../rtl/rd/fdb_rd.sv
fdb_rd_fv.sv
