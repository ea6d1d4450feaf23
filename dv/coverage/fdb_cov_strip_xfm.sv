// ============================================================================
// fdb_cov_strip_xfm.sv : transform generator strip cover points
// ============================================================================

module fdb_cov_strip_xfm (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_done,
    input logic i_flag,
    input logic i_only
);

  c_xfm_pose_one_strip :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_done && i_flag && !i_only);

endmodule

bind fdb_xfm fdb_cov_strip_xfm u_cov_strip (
    .i_clk  (i_clk),
    .i_rst_n(i_rst_n),
    .i_done (form_done),
    .i_flag (pose_flag),
    .i_only (next_first && next_last)
);
