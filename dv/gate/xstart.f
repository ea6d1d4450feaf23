rtl/common/fdb_pkg.sv
dv/gate/tb_xstart.sv
