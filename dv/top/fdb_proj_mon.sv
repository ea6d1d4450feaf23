// ============================================================================
// fdb_proj_mon.sv : evaluator position monitor, bound into fdb_proj
// ============================================================================

module fdb_proj_mon
  import fdb_pkg::*;
#(
    parameter int INDEX = 0
) (
    input logic               i_clk,
    input logic               i_rst_n,
    input map_t               i_map,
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
      fdb_mon_row(INDEX, int'(i_row_y), i_map, MAP_XY_FRAC, MAP_H1_XY_FRAC, MAP_W_FRAC);
    end
    if (i_rst_n && o_valid) begin
      fdb_mon_pos(INDEX, int'(o_ok), int'(o_u), int'(o_v), int'(o_x), int'(o_y), int'(o_code));
    end
  end

endmodule

bind fdb_proj fdb_proj_mon #(.INDEX(INDEX)) u_pos_mon (.*);
