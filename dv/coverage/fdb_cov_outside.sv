// ============================================================================
// fdb_cov_outside.sv : reverse warper mesh cover points
// ============================================================================

module fdb_cov_outside (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_outside,
    input logic i_drop
);

  c_mesh_outside :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_outside);

  c_mesh_drop :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_drop);

endmodule

bind fdb_rev fdb_cov_outside u_cov_outside (
    .i_clk    (i_clk),
    .i_rst_n  (i_rst_n),
    .i_outside(o_pix_valid && i_pix_ready && o_pix.outside),
    .i_drop   (o_mesh_drop)
);

