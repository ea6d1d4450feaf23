// ============================================================================
// fdb_cov_rev.sv : reverse warper window cover points
// ============================================================================

module fdb_cov_rev (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_site,
    input logic i_luma_out,
    input logic i_chroma_out
);

  // Every CbCr footprint outside its window is also outside the luma window,
  // so it is counted among the luma drops as well.
  c_rev_drop_cbcr :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_site && i_luma_out && i_chroma_out);

endmodule

bind fdb_rev_addr fdb_cov_rev u_cov_rev (
    .i_clk       (i_clk),
    .i_rst_n     (i_rst_n),
    .i_site      (s3_r.csite),
    .i_luma_out  (valid_r[3] && !s3_r.hole && lwin_bad),
    .i_chroma_out((cd0_r < clo3_r) || (cd1_r > chi3_r))
);
