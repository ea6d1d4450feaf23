// ============================================================================
// tb_rev_top.sv : texture band and two reverse warpers under test
// ============================================================================

module tb_rev_top
  import fdb_pkg::*;
  import fdb_rev_pkg::*;
#(
    parameter int REF = 0
) (
    input logic i_clk,
    input logic i_rst_n,

    input logic        i_cfg_we,
    input logic [ 8:0] i_cfg_addr,
    input logic [63:0] i_cfg_data,

    input  logic                     i_tex_wvalid,
    input  logic                     i_tex_chroma,
    input  logic [TEX_SLOT_BITS-1:0] i_tex_slot,
    input  logic [WORD_IDX_BITS-1:0] i_tex_word,
    input  logic [   TWORD_BITS-1:0] i_tex_data,
    input  logic [     ROW_BITS-1:0] i_tex_rows,
    input  logic [    CROW_BITS-1:0] i_tex_crows,
    output logic [     ROW_BITS-1:0] o_lfree,
    output logic [    CROW_BITS-1:0] o_cfree,

    input  logic [1:0]                i_item_valid,
    output logic [1:0]                o_item_ready,
    input  logic [1:0]                i_item_head,
    input  logic [1:0]                i_item_lit,
    input  logic [1:0][   Y_BITS-1:0] i_item_y_lo,
    input  logic [1:0][   Y_BITS-1:0] i_item_y_hi,
    input  logic [1:0][MPOS_BITS-1:0] i_item_x,
    input  logic [1:0][MPOS_BITS-1:0] i_item_y,
    input  logic [1:0][MPOS_BITS-1:0] i_item_dx,
    input  logic [1:0][MPOS_BITS-1:0] i_item_dy,

    output logic [1:0]                 o_zr_en,
    output logic [1:0][ZSLOT_BITS-1:0] o_zr_slot,
    output logic [1:0][    X_BITS-1:0] o_zr_x,
    input  logic [1:0][DEPTH_BITS-1:0] i_zr_code,
    input  logic [1:0]                 i_zr_tag,
    input  logic [1:0][  ROW_BITS-1:0] i_zr_rows,
    input  logic [1:0][  DIM_BITS-1:0] i_zr_cols,
    output logic [1:0][  ROW_BITS-1:0] o_zr_release,
    output logic [1:0][  ROW_BITS-1:0] o_lneed,
    output logic [1:0][ CROW_BITS-1:0] o_cneed,

    output logic [1:0]                  o_pix_valid,
    input  logic [1:0]                  i_pix_ready,
    output logic [1:0]                  o_pix_v,
    output logic [1:0]                  o_pix_outside,
    output logic [1:0][   PIX_BITS-1:0] o_pix_y,
    output logic [1:0][   PIX_BITS-1:0] o_pix_cb,
    output logic [1:0][   PIX_BITS-1:0] o_pix_cr,
    output logic [1:0][QDEPTH_BITS-1:0] o_pix_q,
    output logic [1:0]                  o_win_drop,
    output logic [1:0]                  o_win_drop_bank,
    output logic [1:0]                  o_mesh_drop,
    output logic [1:0]                  o_mesh_drop_bank,
    output logic [1:0]                  o_strip_wait
);

  // ==========================================================================
  // Table banks and strip slots from a word-addressed configuration store
  // ==========================================================================
  // Per bank of 64 words: 0 valid, 1 seq, 2 width, 3 height, 4 g,
  // 5 output width, 6 output height, 7 running number of strip 0,
  // 8 log2 of the strip rows, 9 strips. Per slot of 64 words from word 128:
  // 0 rev_valid (bit e for eye e), 1 running strip, 2 + 2m c0 and 3 + 2m c1 of eye m, and
  // 8 + 18m the reverse map of eye m, base entries then increments.
  localparam int CFG_WORDS = 512;
  localparam int SLOT_WORDS = 128;

  logic   [             63:0] cfg_r [CFG_WORDS];
  bank_t  [              1:0] bank;
  strip_t [STRIP_SLOTS-1:0] strip;

  // The store is the testbench's own and takes writes during reset, which
  // clears only the valid words, as the generator clears its slots.
  always_ff @(posedge i_clk) begin
    if (i_cfg_we) begin
      cfg_r[i_cfg_addr] <= i_cfg_data;
    end
    if (!i_rst_n) begin
      cfg_r[0]  <= '0;
      cfg_r[64] <= '0;
      for (int slot = 0; slot < STRIP_SLOTS; slot++) begin
        cfg_r[SLOT_WORDS+64*slot] <= '0;
      end
    end
  end

  // Banks and slots are wide vectors and are cleared whole before their
  // fields are set
  /* verilator lint_off WIDTHCONCAT */
  always_comb begin
    for (int b = 0; b < 2; b++) begin
      bank[b]                = '0;
      bank[b].valid          = cfg_r[64*b][0];
      bank[b].job.seq        = SEQ_BITS'(cfg_r[64*b+1]);
      bank[b].job.width      = DIM_BITS'(cfg_r[64*b+2]);
      bank[b].job.height     = DIM_BITS'(cfg_r[64*b+3]);
      bank[b].job.out_width  = DIM_BITS'(cfg_r[64*b+5]);
      bank[b].job.out_height = DIM_BITS'(cfg_r[64*b+6]);
      bank[b].job.strip_log2 = STRIP_LOG2_BITS'(cfg_r[64*b+8]);
      bank[b].job.strips     = STRIP_IDX_BITS'(cfg_r[64*b+9]);
      bank[b].strip_base     = STRIP_RUN_BITS'(cfg_r[64*b+7]);
      bank[b].g              = G_BITS'(cfg_r[64*b+4]);
    end
    for (int slot = 0; slot < STRIP_SLOTS; slot++) begin
      strip[slot]           = '0;
      strip[slot].rev_valid = cfg_r[SLOT_WORDS+64*slot][1:0];
      strip[slot].run       = STRIP_RUN_BITS'(cfg_r[SLOT_WORDS+64*slot+1]);
      for (int m = 0; m < 2; m++) begin
        strip[slot].qc[m].c0 = MAP_BITS'(cfg_r[SLOT_WORDS+64*slot+2+2*m]);
        strip[slot].qc[m].c1 = MAP_BITS'(cfg_r[SLOT_WORDS+64*slot+3+2*m]);
        for (int k = 0; k < 9; k++) begin
          strip[slot].rev[m].h0[k] = MAP_BITS'(cfg_r[SLOT_WORDS+64*slot+8+18*m+k]);
          strip[slot].rev[m].h1[k] = MAP_BITS'(cfg_r[SLOT_WORDS+64*slot+17+18*m+k]);
        end
      end
    end
  end
  /* verilator lint_on WIDTHCONCAT */

  // ==========================================================================
  // Texture band and the readers of one reference
  // ==========================================================================
  tex_wr_t                   tex_wr;
  tex_req_t  [          1:0] req;
  tex_rsp_t  [          1:0] rsp;
  tex_need_t [          1:0] need;
  logic      [ ROW_BITS-1:0] rows;
  logic      [CROW_BITS-1:0] crows;
  epix_t     [          1:0] pix;

  always_comb begin
    tex_wr        = '0;
    tex_wr.chroma = i_tex_chroma;
    tex_wr.slot   = i_tex_slot;
    tex_wr.word   = i_tex_word;
    tex_wr.data   = i_tex_data;
  end

  fdb_tband u_tband (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_tex_wvalid(i_tex_wvalid),
      .i_tex_wr    (tex_wr),
      .i_tex_rows  (i_tex_rows),
      .i_tex_crows (i_tex_crows),
      .o_lfree     (o_lfree),
      .o_cfree     (o_cfree),
      .o_rows      (rows),
      .o_crows     (crows),
      .i_req       (req),
      .o_rsp       (rsp),
      .i_need      (need)
  );

  for (genvar eye = 0; eye < 2; eye++) begin : g_eye
    mitem_t item;

    always_comb begin
      item            = '0;
      item.head       = i_item_head[eye];
      item.range.lit  = i_item_lit[eye];
      item.range.y_lo = i_item_y_lo[eye];
      item.range.y_hi = i_item_y_hi[eye];
      item.seed.x     = i_item_x[eye];
      item.seed.y     = i_item_y[eye];
      item.seed.dx    = i_item_dx[eye];
      item.seed.dy    = i_item_dy[eye];
    end

    fdb_rev #(
        .INDEX(2 * eye + REF)
    ) u_rev (
        .i_clk           (i_clk),
        .i_rst_n         (i_rst_n),
        .i_bank          (bank),
        .i_strip         (strip),
        .i_seed_valid    (i_item_valid[eye]),
        .o_seed_ready    (o_item_ready[eye]),
        .i_seed          (item),
        .o_zr_en         (o_zr_en[eye]),
        .o_zr_slot       (o_zr_slot[eye]),
        .o_zr_x          (o_zr_x[eye]),
        .i_zr_code       (i_zr_code[eye]),
        .i_zr_tag        (i_zr_tag[eye]),
        .i_zr_rows       (i_zr_rows[eye]),
        .i_zr_cols       (i_zr_cols[eye]),
        .o_zr_release    (o_zr_release[eye]),
        .o_pix_valid     (o_pix_valid[eye]),
        .i_pix_ready     (i_pix_ready[eye]),
        .o_pix           (pix[eye]),
        .o_win_drop      (o_win_drop[eye]),
        .o_win_drop_bank (o_win_drop_bank[eye]),
        .o_mesh_drop     (o_mesh_drop[eye]),
        .o_mesh_drop_bank(o_mesh_drop_bank[eye]),
        .o_tex_req       (req[eye]),
        .i_tex_rsp       (rsp[eye]),
        .o_tex_need      (need[eye]),
        .i_tex_rows      (rows),
        .i_tex_crows     (crows)
    );

    // A row whose steps are done and whose strips are not yet in their slots
    assign o_strip_wait[eye] = u_rev.u_row.announce_pend_r && (u_rev.u_row.hdr_step_r == '0)
                               && !u_rev.u_row.strips_ok_r;

    assign o_pix_v[eye] = pix[eye].valid;
    assign o_pix_outside[eye] = pix[eye].outside;
    assign o_lneed[eye] = need[eye].lrow;
    assign o_cneed[eye] = need[eye].crow;
    assign o_pix_y[eye] = pix[eye].y;
    assign o_pix_cb[eye] = pix[eye].cb;
    assign o_pix_cr[eye] = pix[eye].cr;
    assign o_pix_q[eye] = pix[eye].q;
  end

endmodule
