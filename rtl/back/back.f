rtl/back/fdb_back_pkg.sv
rtl/back/fdb_wr_pack.sv
rtl/back/fdb_wr.sv
rtl/back/fdb_blend.sv
rtl/back/fdb_hfill_rs.sv
rtl/back/fdb_hfill_interp.sv
rtl/back/fdb_hfill_runq.sv
rtl/back/fdb_hfill_track.sv
rtl/back/fdb_hfill_in.sv
rtl/back/fdb_hfill_fill.sv
rtl/back/fdb_hfill.sv
