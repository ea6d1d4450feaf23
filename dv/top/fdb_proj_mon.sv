// ============================================================================
// fdb_proj_mon.sv : evaluator position monitor, bound into fdb_proj
// ============================================================================

module fdb_proj_mon
  import fdb_pkg::*;
#(
    parameter int INDEX = 0,
    parameter int MESH  = 0
) (
    input logic               i_clk,
    input logic               i_rst_n,
    // The odd strip's map is not checked here
    /* verilator lint_off UNUSEDSIGNAL */
    input map_t  [    MESH:0] i_map,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic               i_row_valid,
    input logic  [Y_BITS-1:0] i_row_y,
    input logic               o_valid,
    input logic               o_ok,
    input pos_t               o_u,
    input pos_t               o_v,
    input code_t              o_code,
    input logic  [X_BITS-1:0] o_x,
    input logic  [Y_BITS-1:0] o_y
);

  import "DPI-C" function void fdb_mon_row(
    input int                    index,
    input int                    row_y,
    input bit [$bits(map_t)-1:0] map,
    input int                    xy_frac,
    input int                    h1_xy_frac,
    input int                    w_frac
  );

  import "DPI-C" function void fdb_mon_pos(
    input int index,
    input int ok,
    input int u,
    input int v,
    input int x,
    input int y,
    input int code
  );

  always_ff @(posedge i_clk) begin
    if (i_rst_n && i_row_valid) begin
      fdb_mon_row(INDEX, int'(i_row_y), i_map[0], MAP_XY_FRAC, MAP_H1_XY_FRAC, MAP_W_FRAC);
    end
    if (i_rst_n && o_valid) begin
      fdb_mon_pos(INDEX, int'(o_ok), int'(o_u), int'(o_v), int'(o_x), int'(o_y), int'(o_code));
    end
  end

endmodule

// The reverse evaluators take the maps of two strips. The row is checked
// with the even strip's map, which is the frame's map while strips are off.
bind fdb_proj fdb_proj_mon #(
    .INDEX(INDEX),
    .MESH (MESH)
) u_pos_mon (.*);
