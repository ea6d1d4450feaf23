rtl/ctrl/fdb_ctrl_csr.sv
rtl/ctrl/fdb_ctrl_stage.sv
rtl/ctrl/fdb_ctrl_queue.sv
rtl/ctrl/fdb_ctrl_isp.sv
rtl/ctrl/fdb_ctrl_done.sv
rtl/ctrl/fdb_ctrl.sv
