// ============================================================================
// fdb_cov_strip.sv : per-strip pose cover points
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

module fdb_cov_strip_rev (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_due,
    input logic i_need,
    input logic i_ready,
    input logic i_two
);

  c_rev_strip_wait :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_due && i_need && !i_ready);

  c_rev_strip_switch :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_due && i_need && i_ready && i_two);

endmodule

module fdb_cov_strip_xfm (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_done,
    input logic i_flag,
    input logic i_only
);

  c_xfm_pose_one_strip :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_done && i_flag && !i_only);

endmodule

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

bind fdb_rev_row fdb_cov_strip_rev u_cov_strip (
    .i_clk  (i_clk),
    .i_rst_n(i_rst_n),
    .i_due  (announce_pend_r && (hdr_step_r == '0)),
    .i_need (strip_need_r),
    .i_ready(strips_ok_r),
    .i_two  (strip_lo_r != strip_hi_r)
);

bind fdb_xfm fdb_cov_strip_xfm u_cov_strip (
    .i_clk  (i_clk),
    .i_rst_n(i_rst_n),
    .i_done (form_done),
    .i_flag (pose_flag),
    .i_only (next_first && next_last)
);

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
