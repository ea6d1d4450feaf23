// ============================================================================
// tb_fwd_proj.sv : evaluator and reciprocal test wrapper
// ============================================================================

module tb_fwd_proj
  import fdb_pkg::*;
(
    input  logic                      i_clk,
    input  logic                      i_rst_n,
    input  logic [  $bits(map_t)-1:0] i_map,
    input  logic                      i_row_valid,
    input  logic [        Y_BITS-1:0] i_row_y,
    input  logic                      i_valid,
    input  logic [        X_BITS-1:0] i_x,
    input  logic [    DEPTH_BITS-1:0] i_code,
    input  logic [               7:0] i_tag,
    output logic                      o_valid,
    output logic                      o_ok,
    output logic [      POS_BITS-1:0] o_u,
    output logic [      POS_BITS-1:0] o_v,
    output logic                      o_u_guard,
    output logic                      o_v_guard,
    output logic [      MAP_BITS-1:0] o_w,
    output logic [    DEPTH_BITS-1:0] o_code,
    output logic [        X_BITS-1:0] o_x,
    output logic [        Y_BITS-1:0] o_y,
    output logic [               7:0] o_tag,
    input  logic                      i_mesh_row_valid,
    input  logic                      i_mesh_valid,
    input  logic                      i_seed_valid,
    input  logic [$bits(mseed_t)-1:0] i_seed,
    input  logic                      i_cell_first,
    output logic                      o_mesh_valid,
    output logic                      o_mesh_ok,
    output logic [      POS_BITS-1:0] o_mesh_u,
    output logic [      POS_BITS-1:0] o_mesh_v,
    output logic                      o_mesh_u_guard,
    output logic                      o_mesh_v_guard,
    output logic [      MAP_BITS-1:0] o_mesh_w,
    output logic [    DEPTH_BITS-1:0] o_mesh_code,
    output logic [        X_BITS-1:0] o_mesh_x,
    output logic [        Y_BITS-1:0] o_mesh_y,
    output logic [               7:0] o_mesh_tag,
    input  logic                      i_recip_valid,
    input  logic [ RECIP_IN_BITS-1:0] i_recip_x,
    output logic                      o_recip_valid,
    output logic [    RECIP_BITS-1:0] o_recip_r,
    output logic [               5:0] o_recip_p
);

  pos_t u;
  pos_t v;
  logic signed [MAP_BITS-1:0] w;

  fdb_proj #(
      .TAG_BITS(8),
      .INDEX   (0),
      .MESH    (0)
  ) u_proj (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_map       (map_t'(i_map)),
      .i_row_valid (i_row_valid),
      .i_row_y     (i_row_y),
      .i_valid     (i_valid),
      .i_x         (i_x),
      .i_code      (i_code),
      .i_tag       (i_tag),
      .i_seed_valid(1'b0),
      .i_seed      ('0),
      .i_cell_first(1'b0),
      .o_valid     (o_valid),
      .o_ok        (o_ok),
      .o_u         (u),
      .o_v         (v),
      .o_u_guard   (o_u_guard),
      .o_v_guard   (o_v_guard),
      .o_w         (w),
      .o_code      (o_code),
      .o_x         (o_x),
      .o_y         (o_y),
      .o_tag       (o_tag)
  );

  assign o_u = u;
  assign o_v = v;
  assign o_w = w;

  // Mesh use, with the same map for both strip tags, row and pixel data
  pos_t                       mesh_u;
  pos_t                       mesh_v;
  logic signed [MAP_BITS-1:0] mesh_w;

  fdb_proj #(
      .TAG_BITS(8),
      .INDEX   (4),
      .MESH    (1)
  ) u_mesh (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_map       ({2{map_t'(i_map)}}),
      .i_row_valid (i_mesh_row_valid),
      .i_row_y     (i_row_y),
      .i_valid     (i_mesh_valid),
      .i_x         (i_x),
      .i_code      (i_code),
      .i_tag       (i_tag),
      .i_seed_valid(i_seed_valid),
      .i_seed      (mseed_t'(i_seed)),
      .i_cell_first(i_cell_first),
      .o_valid     (o_mesh_valid),
      .o_ok        (o_mesh_ok),
      .o_u         (mesh_u),
      .o_v         (mesh_v),
      .o_u_guard   (o_mesh_u_guard),
      .o_v_guard   (o_mesh_v_guard),
      .o_w         (mesh_w),
      .o_code      (o_mesh_code),
      .o_x         (o_mesh_x),
      .o_y         (o_mesh_y),
      .o_tag       (o_mesh_tag)
  );

  assign o_mesh_u = mesh_u;
  assign o_mesh_v = mesh_v;
  assign o_mesh_w = mesh_w;

  fdb_recip u_recip (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(i_recip_valid),
      .i_x    (i_recip_x),
      .o_valid(o_recip_valid),
      .o_r    (o_recip_r),
      .o_p    (o_recip_p)
  );

endmodule
