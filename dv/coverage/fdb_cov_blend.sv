// ============================================================================
// fdb_cov_blend.sv : blender weight and depth test cover points
// ============================================================================

module fdb_cov_blend (
    input logic        i_clk,
    input logic        i_rst_n,
    input logic        i_valid,
    input logic [10:0] i_weight,
    input logic [ 1:0] i_present,
    input logic        i_both,
    input logic        i_apart,
    input logic        i_ref0_nearer
);

  // A weight of 1024 or 0 takes its reference alone when that pixel is valid
  logic alone;
  logic mix;
  logic depth_test;

  assign alone      = (i_weight == 11'd1024 && i_present[0]) || (i_weight == 11'd0 && i_present[1]);
  assign mix        = i_valid && !alone && i_both && !i_apart;
  assign depth_test = i_valid && !alone && i_both && i_apart;

  c_blend_weight_1024 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    i_valid && i_weight == 11'd1024 && i_present[0]);
  c_blend_weight_0 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    i_valid && i_weight == 11'd0 && i_present[1]);
  c_blend_weight_512 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) mix && i_weight == 11'd512);
  c_blend_weight_general :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    mix && i_weight != 11'd512 && i_weight != 11'd0 && i_weight != 11'd1024);

  c_blend_nearer_ref0 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) depth_test && i_ref0_nearer);
  c_blend_nearer_ref1 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) depth_test && !i_ref0_nearer);

endmodule

bind fdb_blend fdb_cov_blend u_cov_blend (
    .i_clk        (i_clk),
    .i_rst_n      (i_rst_n),
    .i_valid      (s3_valid_r),
    .i_weight     (11'(w0_r)),
    .i_present    ({s3_pix_r[1].valid, s3_pix_r[0].valid}),
    .i_both       (&cand),
    .i_apart      (s3_apart_r),
    .i_ref0_nearer(s3_q0_nearer_r)
);
