// ============================================================================
// fdb_cov_dband.sv : depth band arbitration cover points
// ============================================================================

module fdb_cov_dband #(
    parameter int WAIT_MAX = 4
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_pf_req,
    input logic i_pf_gnt
);

  c_dband_won_after_wait :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    (i_pf_req && !i_pf_gnt) [* WAIT_MAX] ##1 i_pf_gnt);

endmodule

bind fdb_dband fdb_cov_dband #(
    .WAIT_MAX(WAIT_MAX)
) u_cov_dband (
    .i_clk   (i_clk),
    .i_rst_n (i_rst_n),
    .i_pf_req(i_pf_req && init_done_r),
    .i_pf_gnt(pf_gnt)
);
