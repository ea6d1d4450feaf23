// ============================================================================
// fdb_cov_strip_ring.sv : strip ring cover points
// ============================================================================

// A last strip is long when the frame ends past one more STRIP_ROWS.
module fdb_cov_strip_ring #(
    parameter int ROWS  = 14,
    parameter int INDEX = 5,
    parameter int LOG2  = 4
) (
    input logic             i_clk,
    input logic             i_rst_n,
    input logic             i_offer,
    input logic             i_last,
    input logic [ ROWS-1:0] i_end,
    input logic [INDEX-1:0] i_index,
    input logic [ LOG2-1:0] i_log2
);

  logic [ROWS-1:0] strip_end;

  assign strip_end = (ROWS'(i_index) + 1'b1) << i_log2;

  c_ring_long_last :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_offer && i_last && (i_end > strip_end));

endmodule

bind fdb_xfm_ring fdb_cov_strip_ring #(
    .ROWS ($bits(length)),
    .INDEX($bits(index)),
    .LOG2 ($bits(head.strip_log2))
) u_cov_strip (
    .i_clk  (i_clk),
    .i_rst_n(i_rst_n),
    .i_offer((frames_r != '0) && !hold),
    .i_last (last),
    .i_end  (length),
    .i_index(index),
    .i_log2 (head.strip_log2)
);
