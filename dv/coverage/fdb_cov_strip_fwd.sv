// ============================================================================
// fdb_cov_strip_fwd.sv : forward warper strip cover points
// ============================================================================

// Entries are {code, tag} with the tag in bit 0.
module fdb_cov_strip_fwd #(
    parameter int ENTRY = 13,
    parameter int LANES = 16
) (
    input logic                     i_clk,
    input logic                     i_rst_n,
    input logic                     i_row_due,
    input logic                     i_slot_ready,
    input logic                     i_pix,
    input logic [ENTRY-1:0]         i_entry,
    input logic [LANES*ENTRY-1:0]   i_base,
    input logic [$clog2(LANES)-1:0] i_lane
);

  logic [ENTRY-1:0] held;

  assign held = i_base[int'(i_lane)*ENTRY+:ENTRY];

  c_fwd_strip_wait :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_row_due && !i_slot_ready);

  c_fwd_strip_tie :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    i_pix && (i_entry[ENTRY-1:1] != '0) && (i_entry[ENTRY-1:1] == held[ENTRY-1:1])
    && (i_entry[0] != held[0]));

endmodule

bind fdb_fwd fdb_cov_strip_fwd #(
    .ENTRY(ENTRY_BITS),
    .LANES(WORD_PIX)
) u_cov_strip (
    .i_clk       (i_clk),
    .i_rst_n     (i_rst_n),
    .i_row_due   (frame_active_r && (ann_row_r < height_r) && !nxt_valid_r && (strip_wait_r == '0)),
    .i_slot_ready(row_slot_valid && (row_slot_run == row_run_r)),
    .i_pix       (m_pix_r),
    .i_entry     (m_r.entry),
    .i_base      (base),
    .i_lane      (m_r.lane)
);
