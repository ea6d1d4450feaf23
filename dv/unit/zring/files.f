rtl/common/fdb_pkg.sv
rtl/common/fdb_ram_1r1w.sv
rtl/rev/fdb_zring.sv
dv/unit/zring/tb_fdb_zring.sv
