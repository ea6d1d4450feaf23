# ============================================================================
# queue.sby : job queue and completion FIFO, proof by k-induction
# ============================================================================

[tasks]
job
done

[options]
mode prove
depth 2

[engines]
smtbmc yices

[script]
job:  read_slang -D FORMAL -D SYNTHESIS --top fdb_ctrl_queue_fv fdb_pkg.sv fdb_fv_pkg.sv fdb_ram_1r1w.sv fdb_ctrl_queue.sv fdb_ctrl_queue_fv.sv
done: read_slang -D FORMAL -D SYNTHESIS --top fdb_ctrl_done_fv fdb_pkg.sv fdb_fv_pkg.sv fdb_ctrl_done.sv fdb_ctrl_done_fv.sv
job:  prep -top fdb_ctrl_queue_fv
done: prep -top fdb_ctrl_done_fv

[files]
../../rtl/common/fdb_pkg.sv
../../rtl/common/fdb_ram_1r1w.sv
../../rtl/ctrl/fdb_ctrl_queue.sv
../../rtl/ctrl/fdb_ctrl_done.sv
fdb_fv_pkg.sv
fdb_ctrl_queue_fv.sv
fdb_ctrl_done_fv.sv
