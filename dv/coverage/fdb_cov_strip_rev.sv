// ============================================================================
// fdb_cov_strip_rev.sv : reverse warper strip cover points
// ============================================================================

module fdb_cov_strip_rev (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_due,
    input logic i_need,
    input logic i_ready,
    input logic i_two
);

  c_rev_strip_wait :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_due && i_need && !i_ready);

  c_rev_strip_switch :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_due && i_need && i_ready && i_two);

endmodule

bind fdb_rev_row fdb_cov_strip_rev u_cov_strip (
    .i_clk  (i_clk),
    .i_rst_n(i_rst_n),
    .i_due  (announce_pend_r && (hdr_step_r == '0)),
    .i_need (strip_need_r),
    .i_ready(strips_ok_r),
    .i_two  (strip_lo_r != strip_hi_r)
);
