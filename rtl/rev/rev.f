rtl/rev/fdb_rev_pkg.sv
rtl/rev/fdb_tband.sv
rtl/rev/fdb_rev_rel.sv
rtl/rev/fdb_rev_row.sv
rtl/rev/fdb_rev_pix.sv
rtl/rev/fdb_rev_addr.sv
rtl/rev/fdb_rev_q.sv
rtl/rev/fdb_rev_interp.sv
rtl/rev/fdb_rev.sv
rtl/rev/fdb_zring.sv
