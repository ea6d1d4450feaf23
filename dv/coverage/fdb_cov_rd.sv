// ============================================================================
// fdb_cov_rd.sv : read engine cover points
// ============================================================================

module fdb_cov_rd (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_full,
    input logic i_early_last,
    input logic i_err_first,
    input logic i_err_depth,
    input logic i_err_mesh,
    input logic i_err_pose,
    input logic i_pose_waiting
);

  c_rd_slots_full :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) !i_full ##1 i_full);

  c_rd_out_of_order :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_early_last);

  c_rd_err_depth :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_err_first && i_err_depth);

  c_rd_err_texture :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    i_err_first && !i_err_depth && !i_err_mesh && !i_err_pose);

  c_rd_err_mesh :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_err_first && i_err_mesh);

  c_rd_err_pose :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_err_first && i_err_pose);

  c_rd_pose_credits :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_pose_waiting);

endmodule

// The engine is full when every ID is out or the order table is full. A burst
// completes early when its last beat arrives while the oldest burst still
// waits for data. The pose stream waits when its reference has too few
// credits for its next burst.
bind fdb_rd fdb_cov_rd u_cov_rd (
    .i_clk       (i_clk),
    .i_rst_n     (i_rst_n),
    .i_full      ((id_free_r == '0) || (int'(count_r) == ORDERS)),
    .i_early_last(beat_valid_r && beat_last_r && id_lower_r[beat_id_r] != retire_ptr_r &&
                  !done_r[retire_ptr_r]),
    .i_err_first (out_valid_r && out_first_r && out_err_r),
    .i_err_depth (int'(out_kind) == KIND_DEPTH),
    .i_err_mesh  (out_mesh),
    .i_err_pose  (out_pose),
    .i_pose_waiting(u_pose.active_r && !u_pose.grant_r &&
                    (int'(u_pose.credit_r[u_pose.ref_r]) < int'(u_pose.entries)))
);
