rtl/common/fdb_pkg.sv
rtl/common/fdb_ram_1r1w.sv
rtl/common/fdb_fifo.sv
rtl/common/fdb_add.sv
rtl/common/fdb_mul.sv
rtl/back/fdb_back_pkg.sv
rtl/back/fdb_hfill_rs.sv
rtl/back/fdb_hfill_interp.sv
rtl/back/fdb_hfill_runq.sv
rtl/back/fdb_hfill_track.sv
rtl/back/fdb_hfill_in.sv
rtl/back/fdb_hfill_fill.sv
rtl/back/fdb_hfill.sv
dv/unit/hfill/tb_hfill.sv
