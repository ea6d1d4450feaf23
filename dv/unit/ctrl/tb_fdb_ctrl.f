-f rtl/common.f
-f rtl/ctrl/fdb_ctrl.f
dv/unit/ctrl/tb_fdb_ctrl.sv
dv/unit/ctrl/fdb_regs_check.c
