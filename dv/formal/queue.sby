# ============================================================================
# queue.sby : job queue, completion FIFO and control unit, k-induction
# ============================================================================

[tasks]
job
done
refuse
held

[options]
mode prove
depth 2

[engines]
smtbmc yices

[script]
job:  read_slang -D FORMAL -D SYNTHESIS --top fdb_ctrl_queue_fv fdb_pkg.sv fdb_fv_pkg.sv fdb_ram_1r1w.sv fdb_ctrl_queue.sv fdb_fv_start.sv fdb_ctrl_queue_fv.sv
done: read_slang -D FORMAL -D SYNTHESIS --top fdb_ctrl_done_fv fdb_pkg.sv fdb_fv_pkg.sv fdb_ctrl_done.sv fdb_fv_start.sv fdb_ctrl_done_fv.sv
refuse: read_slang -D FORMAL -D SYNTHESIS --top fdb_ctrl_fv fdb_pkg.sv fdb_ram_1r1w.sv fdb_ctrl_csr.sv fdb_ctrl_stage.sv fdb_ctrl_queue.sv fdb_ctrl_isp.sv fdb_ctrl_done.sv fdb_ctrl.sv fdb_fv_start.sv fdb_ctrl_fv.sv
held: read_slang -D FORMAL -D SYNTHESIS --top fdb_ctrl_held_fv fdb_pkg.sv fdb_ram_1r1w.sv fdb_ctrl_csr.sv fdb_ctrl_stage.sv fdb_ctrl_queue.sv fdb_ctrl_isp.sv fdb_ctrl_done.sv fdb_ctrl.sv fdb_fv_start.sv fdb_ctrl_held_fv.sv
job:  prep -top fdb_ctrl_queue_fv
done: prep -top fdb_ctrl_done_fv
refuse: prep -top fdb_ctrl_fv
held: prep -top fdb_ctrl_held_fv

# Free the decoded CTRL write and the staging check, so that pushes and
# counter clears come in any cycle
refuse: flatten
refuse: cutpoint fdb_ctrl_fv/w:u_dut.push_req fdb_ctrl_fv/w:u_dut.clr_cnt fdb_ctrl_fv/w:u_dut.stage_ok
refuse: opt_clean

[files]
fdb_fv_start.sv
../../rtl/common/fdb_pkg.sv
../../rtl/common/fdb_ram_1r1w.sv
../../rtl/ctrl/fdb_ctrl_queue.sv
../../rtl/ctrl/fdb_ctrl_done.sv
../../rtl/ctrl/fdb_ctrl_csr.sv
../../rtl/ctrl/fdb_ctrl_stage.sv
../../rtl/ctrl/fdb_ctrl_isp.sv
../../rtl/ctrl/fdb_ctrl.sv
fdb_fv_pkg.sv
fdb_ctrl_queue_fv.sv
fdb_ctrl_done_fv.sv
fdb_ctrl_fv.sv
fdb_ctrl_held_fv.sv
