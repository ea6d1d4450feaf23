// ============================================================================
// tb_fwd_band.sv : warper, depth band and post-filter test wrapper
// ============================================================================

module tb_fwd_band
  import fdb_pkg::*;
(
    input  logic                                        i_clk,
    input  logic                                        i_rst_n,
    input  logic [            1:0]                      i_bank_valid,
    input  logic [            1:0][       SEQ_BITS-1:0] i_bank_seq,
    input  logic [            1:0][       DIM_BITS-1:0] i_bank_width,
    input  logic [            1:0][       DIM_BITS-1:0] i_bank_height,
    input  logic [            1:0][ STRIP_RUN_BITS-1:0] i_bank_strip_base,
    input  logic [            1:0][STRIP_LOG2_BITS-1:0] i_bank_strip_log2,
    input  logic [            1:0][ STRIP_IDX_BITS-1:0] i_bank_strips,
    input  logic [STRIP_SLOTS-1:0]                      i_slot_valid,
    input  logic [STRIP_SLOTS-1:0][ STRIP_RUN_BITS-1:0] i_slot_run,
    input  logic [STRIP_SLOTS-1:0][   $bits(map_t)-1:0] i_slot_map,
    output logic                                        o_announce,
    output logic                                        o_strip_wait,
    input  logic                                        i_dep_valid,
    output logic                                        o_dep_ready,
    input  logic [ DWORD_BITS-1:0]                      i_dep_data,
    output logic                                        o_band_drop,
    output logic                                        o_band_drop_bank,
    output logic                                        o_med_valid,
    input  logic                                        i_med_ready,
    output logic [ DEPTH_BITS-1:0]                      o_med_code,
    output logic                                        o_med_tag,
    output logic                                        o_med_last,
    output logic                                        o_feed,
    output logic                                        o_hold,
    output logic                                        o_pf_req,
    output logic                                        o_pf_gnt,
    output logic                                        o_busy,
    output logic                                        o_merge,
    output logic                                        o_forward,
    output logic                                        o_tie,
    output logic [            1:0]                      o_tie_path,
    output logic                                        o_tie_tag,
    output logic                                        o_init_done,
    output logic [   ROW_BITS-1:0]                      o_done_rows,
    output logic [   ROW_BITS-1:0]                      o_clr_rows
);

  localparam int INDEX = 1;

  localparam int EYE = INDEX % 2;

  bank_t  [            1:0] bank;
  strip_t [STRIP_SLOTS-1:0] strip;

  always_comb begin
    for (int b = 0; b < 2; b++) begin
      bank[b]                = bank_t'(0);
      bank[b].valid          = i_bank_valid[b];
      bank[b].job.seq        = i_bank_seq[b];
      bank[b].job.width      = i_bank_width[b];
      bank[b].job.height     = i_bank_height[b];
      bank[b].job.strip_log2 = i_bank_strip_log2[b];
      bank[b].job.strips     = i_bank_strips[b];
      bank[b].strip_base     = i_bank_strip_base[b];
    end
  end

  // The other eye's map and the reverse maps hold the complement, so that a
  // warper reading the wrong map moves every pixel.
  always_comb begin
    for (int s = 0; s < STRIP_SLOTS; s++) begin
      strip[s]             = strip_t'(0);
      strip[s].fwd_valid   = i_slot_valid[s];
      strip[s].rev_valid   = {2{!i_slot_valid[s]}};
      strip[s].run         = i_slot_run[s];
      strip[s].fwd[EYE]    = map_t'(i_slot_map[s]);
      strip[s].fwd[1-EYE]  = ~map_t'(i_slot_map[s]);
      strip[s].rev[0]      = ~map_t'(i_slot_map[s]);
      strip[s].rev[1]      = ~map_t'(i_slot_map[s]);
    end
  end

  logic                        band_ren;
  logic  [DBAND_SLOT_BITS-1:0] band_rslot;
  logic  [  WORD_IDX_BITS-1:0] band_rword;
  logic  [     EWORD_BITS-1:0] band_rdata;
  logic                        band_wen;
  logic  [DBAND_SLOT_BITS-1:0] band_wslot;
  logic  [  WORD_IDX_BITS-1:0] band_wword;
  logic  [     EWORD_BITS-1:0] band_wdata;
  logic                        band_wnext;
  logic  [  WORD_IDX_BITS-1:0] band_wnext_word;
  logic                        band_hold;
  logic                        init_done;
  logic  [       ROW_BITS-1:0] done_rows;
  logic  [       ROW_BITS-1:0] clr_rows;
  logic                        pf_req;
  logic  [DBAND_SLOT_BITS-1:0] pf_slot;
  logic  [  WORD_IDX_BITS-1:0] pf_word;
  logic                        pf_gnt;
  logic                        pf_rvalid;
  logic  [     EWORD_BITS-1:0] pf_rdata;
  code_t                       med_code;
  logic                        fwd_busy;
  logic                        med_busy;
  /* verilator lint_off UNUSEDSIGNAL */
  logic  [       SEQ_BITS-1:0] med_frames;
  /* verilator lint_on UNUSEDSIGNAL */

  fdb_fwd #(
      .INDEX(INDEX)
  ) u_fwd (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_bank           (bank),
      .i_strip          (strip),
      .i_dep_valid      (i_dep_valid),
      .o_dep_ready      (o_dep_ready),
      .i_dep_data       (i_dep_data),
      .o_band_drop      (o_band_drop),
      .o_band_drop_bank (o_band_drop_bank),
      .i_band_init_done (init_done),
      .i_clr_rows       (clr_rows),
      .o_band_ren       (band_ren),
      .o_band_rslot     (band_rslot),
      .o_band_rword     (band_rword),
      .i_band_rdata     (band_rdata),
      .o_band_wen       (band_wen),
      .o_band_wslot     (band_wslot),
      .o_band_wword     (band_wword),
      .o_band_wdata     (band_wdata),
      .o_band_wnext     (band_wnext),
      .o_band_wnext_word(band_wnext_word),
      .i_band_hold      (band_hold),
      .o_done_rows      (done_rows),
      .o_busy           (fwd_busy)
  );

  fdb_dband #(
      .INDEX(INDEX)
  ) u_dband (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .o_init_done     (init_done),
      .i_fwd_ren       (band_ren),
      .i_fwd_rslot     (band_rslot),
      .i_fwd_rword     (band_rword),
      .o_fwd_rdata     (band_rdata),
      .i_fwd_wen       (band_wen),
      .i_fwd_wslot     (band_wslot),
      .i_fwd_wword     (band_wword),
      .i_fwd_wdata     (band_wdata),
      .i_fwd_wnext     (band_wnext),
      .i_fwd_wnext_word(band_wnext_word),
      .o_fwd_hold      (band_hold),
      .i_pf_req        (pf_req),
      .i_pf_slot       (pf_slot),
      .i_pf_word       (pf_word),
      .o_pf_gnt        (pf_gnt),
      .o_pf_rvalid     (pf_rvalid),
      .o_pf_rdata      (pf_rdata)
  );

  fdb_median #(
      .INDEX(INDEX)
  ) u_median (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_bank     (bank),
      .i_done_rows(done_rows),
      .o_clr_rows (clr_rows),
      .o_pf_req   (pf_req),
      .o_pf_slot  (pf_slot),
      .o_pf_word  (pf_word),
      .i_pf_gnt   (pf_gnt),
      .i_pf_rvalid(pf_rvalid),
      .i_pf_rdata (pf_rdata),
      .o_med_valid(o_med_valid),
      .i_med_ready(i_med_ready),
      .o_med_code (med_code),
      .o_med_tag  (o_med_tag),
      .o_med_last (o_med_last),
      .o_busy     (med_busy),
      .o_frames   (med_frames)
  );

  assign o_med_code = med_code;
  assign o_feed = u_fwd.feed;
  assign o_hold = band_hold;
  assign o_pf_req = pf_req;
  assign o_pf_gnt = pf_gnt;
  assign o_busy = fwd_busy || med_busy || !init_done;
  assign o_merge = u_fwd.m_r.kind == 2'd1 && u_fwd.m_hit_r;
  assign o_forward   = u_fwd.m_r.kind == 2'd1 && !u_fwd.m_hit_r && u_fwd.ev_valid_r
                    && u_fwd.ev_slot_r == u_fwd.m_r.slot && u_fwd.ev_word_r == u_fwd.m_r.word;
  assign o_announce = u_fwd.announce;
  // A row that waits only for the maps of its strip
  assign o_strip_wait = u_fwd.frame_active_r && u_fwd.ann_row_r < u_fwd.height_r
                     && !u_fwd.nxt_valid_r && (!u_fwd.cur_valid_r || u_fwd.cur_x_r != '0)
                     && u_fwd.slot_free_r && u_fwd.strip_wait_r == '0 && !u_fwd.strip_ready_r;
  assign o_init_done = init_done;
  assign o_done_rows = done_rows;
  assign o_clr_rows = clr_rows;

  // Ties of equal codes with different tags at the merge, by the path of the
  // entry already held: 1 band read, 2 write-back merge, 3 forwarded write-back
  entry_t held;

  assign held       = u_fwd.base_ref[u_fwd.m_r.lane*ENTRY_BITS+:ENTRY_BITS];
  assign o_tie      = u_fwd.m_r.kind == 2'd1 && held.code == u_fwd.m_r.entry.code
                   && held.tag != u_fwd.m_r.entry.tag;
  assign o_tie_path = u_fwd.m_hit_r ? 2'd2 : (o_forward ? 2'd3 : 2'd1);
  assign o_tie_tag  = u_fwd.m_r.entry.tag;

  // ==========================================================================
  // Invariants
  // ==========================================================================
  // Nothing is written outside the live part of the ring: every forward
  // write targets a row whose slot the post-filter has not released.
  logic signed [ROW_BITS-1:0] ring_lead;

  assign ring_lead = done_rows - clr_rows;

  a_ring_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) int'(ring_lead) <= DBAND_ROWS)
  else $error("warper ran more than a ring ahead of the post-filter");

endmodule
