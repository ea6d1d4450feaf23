rtl/common/fdb_pkg.sv
rtl/xfm/fdb_xfm_pkg.sv
rtl/xfm/fdb_xfm_ring.sv
dv/unit/xring/tb_xring.sv
