rtl/common/fdb_pkg.sv
rtl/common/fdb_ram_1r1w.sv
rtl/common/fdb_fifo.sv
rtl/back/fdb_back_pkg.sv
rtl/back/fdb_wr_pack.sv
rtl/back/fdb_wr.sv
dv/unit/wr/tb_wr.sv
