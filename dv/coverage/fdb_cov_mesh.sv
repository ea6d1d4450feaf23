// ============================================================================
// fdb_cov_mesh.sv : mesh output grid cover points
// ============================================================================

module fdb_cov_mesh_rev (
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

module fdb_cov_mesh_unit
  import fdb_pkg::*;
(
    input logic   i_clk,
    input logic   i_rst_n,
    input logic   i_item,
    input mitem_t i_seed,
    input logic   i_pace,
    input bank_t  i_bank
);

  c_mesh_range_limit :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    i_item && i_seed.head && i_seed.range.lit
    && (int'(i_seed.range.y_hi) - int'(i_seed.range.y_lo) == ZROWS - 1));

  c_mesh_pace :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_pace);

  c_mesh_small_output :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    i_bank.valid && i_bank.job.mesh_en
    && ((i_bank.job.out_width < i_bank.job.width) || (i_bank.job.out_height < i_bank.job.height)));

endmodule

bind fdb_rev fdb_cov_mesh_rev u_cov_mesh (
    .i_clk    (i_clk),
    .i_rst_n  (i_rst_n),
    .i_outside(o_pix_valid && i_pix_ready && o_pix.outside),
    .i_drop   (o_mesh_drop)
);

bind fdb_mesh fdb_cov_mesh_unit u_cov_mesh (
    .i_clk  (i_clk),
    .i_rst_n(i_rst_n),
    .i_item (o_seed_valid[0] && i_seed_ready[0]),
    .i_seed (o_seed[0]),
    .i_pace (o_pace),
    .i_bank (i_bank[0])
);
