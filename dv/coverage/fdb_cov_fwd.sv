// ============================================================================
// fdb_cov_fwd.sv : forward warper cover points
// ============================================================================

module fdb_cov_fwd (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_pix,
    input logic i_hit,
    input logic i_flush,
    input logic i_wb_valid
);

  // Merge state of the last pixel op
  logic last_merged_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      last_merged_r <= 1'b0;
    end else if (i_pix) begin
      last_merged_r <= i_hit;
    end
  end

  c_fwd_row_end_merged :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_flush && i_wb_valid && last_merged_r);

endmodule

bind fdb_fwd fdb_cov_fwd u_cov_fwd (
    .i_clk     (i_clk),
    .i_rst_n   (i_rst_n),
    .i_pix     (m_r.kind == OP_PIX),
    .i_hit     (m_hit_r),
    .i_flush   (m_r.kind == OP_FLUSH),
    .i_wb_valid(wb_valid_r)
);
