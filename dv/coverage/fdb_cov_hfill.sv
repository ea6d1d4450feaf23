// ============================================================================
// fdb_cov_hfill.sv : hole filler run cover points
// ============================================================================

module fdb_cov_hfill #(
    parameter int LEN_BITS = 12
) (
    input logic                i_clk,
    input logic                i_rst_n,
    input logic                i_start,
    input logic                i_has_left,
    input logic                i_has_right,
    input logic [LEN_BITS-1:0] i_len,
    input logic [         2:0] i_narrow
);

  // Luma runs, counted once at their first pixel
  logic narrow;

  assign narrow = i_start && i_has_left && i_has_right && (i_len <= LEN_BITS'(i_narrow));

  c_hfill_narrow_1 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) narrow && i_len == LEN_BITS'(1));
  c_hfill_narrow_2 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) narrow && i_len == LEN_BITS'(2));
  c_hfill_narrow_3 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) narrow && i_len == LEN_BITS'(3));
  c_hfill_narrow_4 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) narrow && i_len == LEN_BITS'(4));

  c_hfill_edge_run :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_start && (i_has_left != i_has_right));

  c_hfill_invalid_row :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_start && !i_has_left && !i_has_right);

endmodule

bind fdb_hfill_fill fdb_cov_hfill #(
    .LEN_BITS(X_BITS + 1)
) u_cov_hfill (
    .i_clk      (i_clk),
    .i_rst_n    (i_rst_n),
    .i_start    (o_yrun_pop),
    .i_has_left (has_left),
    .i_has_right(has_right),
    .i_len      (len),
    .i_narrow   (i_narrow)
);
