rtl/common/fdb_pkg.sv
rtl/common/fdb_ram_1r1w.sv
rtl/common/fdb_fifo.sv
rtl/common/fdb_add.sv
rtl/common/fdb_mul.sv
rtl/back/fdb_blend.sv
dv/unit/blend/tb_blend.sv
