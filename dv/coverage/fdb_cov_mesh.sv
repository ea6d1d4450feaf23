// ============================================================================
// fdb_cov_mesh.sv : mesh unit cover points
// ============================================================================

module fdb_cov_mesh (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_range_limit,
    input logic i_pace,
    input logic i_small
);

  c_mesh_range_limit :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_range_limit);

  c_mesh_pace :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_pace);

  c_mesh_small_output :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_small);

endmodule

// A header whose clamped range fills the ring exactly, and a mesh job whose
// output is smaller than the eye view in either direction
bind fdb_mesh fdb_cov_mesh u_cov_mesh (
    .i_clk        (i_clk),
    .i_rst_n      (i_rst_n),
    .i_range_limit(o_seed_valid[0] && i_seed_ready[0] && o_seed[0].head && o_seed[0].range.lit
                   && (int'(o_seed[0].range.y_hi) - int'(o_seed[0].range.y_lo) == ZROWS - 1)),
    .i_pace       (o_pace),
    .i_small      (i_bank[0].valid && i_bank[0].job.mesh_en
                   && ((i_bank[0].job.out_width < i_bank[0].job.width)
                       || (i_bank[0].job.out_height < i_bank[0].job.height)))
);
