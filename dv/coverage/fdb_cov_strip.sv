// ============================================================================
// fdb_cov_strip.sv : per-strip pose cover points
// ============================================================================

module fdb_cov_strip_fwd
  import fdb_pkg::*;
(
    input logic                  i_clk,
    input logic                  i_rst_n,
    input logic                  i_row_due,
    input logic                  i_slot_ready,
    input logic                  i_pix,
    input entry_t                i_entry,
    input logic [EWORD_BITS-1:0] i_base,
    input logic [$clog2(WORD_PIX)-1:0] i_lane
);

  entry_t held;

  assign held = i_base[int'(i_lane)*ENTRY_BITS+:ENTRY_BITS];

  c_fwd_strip_wait :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_row_due && !i_slot_ready);

  c_fwd_strip_tie :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    i_pix && i_entry.code != '0 && i_entry.code == held.code && i_entry.tag != held.tag);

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

module fdb_cov_strip_ring (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_start,
    input logic i_last,
    input logic i_long
);

  c_ring_long_last :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_start && i_last && i_long);

endmodule

bind fdb_fwd fdb_cov_strip_fwd u_cov_strip (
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

bind fdb_xfm_ring fdb_cov_strip_ring u_cov_strip (
    .i_clk  (i_clk),
    .i_rst_n(i_rst_n),
    .i_start((frames_r != '0) && !hold),
    .i_last (last),
    .i_long (length > ((row_t'(index) + 1'b1) << head.strip_log2))
);
