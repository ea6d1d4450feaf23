// ============================================================================
// fdb_rev_addr.sv : source footprint, clamping and window check
// ============================================================================

module fdb_rev_addr
  import fdb_pkg::*;
  import fdb_rev_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input bank_t [1:0] i_bank,

    input logic           i_valid,
    input logic           i_ok,
    input pos_t           i_u,
    input pos_t           i_v,
    input code_t          i_code,
    input logic           i_x_odd,
    input logic           i_y_odd,
    // The strip fields serve the eye inverse depth only
    /* verilator lint_off UNUSEDSIGNAL */
    input rev_tag_t       i_tag,
    input rev_win_t [1:0] i_win,
    /* verilator lint_on UNUSEDSIGNAL */

    output tex_req_t       o_req,
    output logic           o_valid,
    output logic           o_hole,
    output logic           o_outside,
    output logic           o_csite,
    output logic           o_sel,
    output logic           o_row_last,
    output logic           o_frame_last,
    output logic     [5:0] o_lfx,
    output logic     [5:0] o_lfy,
    output logic     [3:0] o_lcol0,
    output logic     [3:0] o_lcol1,
    output logic           o_lnext,
    output logic     [5:0] o_cfx,
    output logic     [5:0] o_cfy,
    output logic     [2:0] o_ccol0,
    output logic     [2:0] o_ccol1,
    output logic           o_cnext,
    output logic           o_win_drop
);

  localparam int FRAC = 6;
  localparam int COORD = POS_BITS - POS_FRAC + 2;  // signed sample index
  localparam int REL = Y_BITS + 2;  // signed row offset
  localparam int LSLOT_SUM = TEX_SLOT_BITS + 2;
  localparam int CSLOT_SUM = TEX_CSLOT_BITS + 2;
  localparam int LWIN = BAND + 1;

  typedef logic signed [COORD-1:0] coord_t;

  // Fields that ride along every stage
  typedef struct packed {
    logic            hole;
    logic            outside;
    logic            csite;
    logic            sel;
    logic            row_last;
    logic            frame_last;
    logic [FRAC-1:0] lfx;
    logic [FRAC-1:0] lfy;
    logic [FRAC-1:0] cfx;
    logic [FRAC-1:0] cfy;
  } side_t;

  // ==========================================================================
  // Stage 1: sample grid positions
  // ==========================================================================
  logic [5:1] valid_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= '0;
    end else begin
      valid_r <= {valid_r[4:1], i_valid};
    end
  end

  side_t                    s1_r;
  logic                     par_r [2];
  coord_t                   lx0_r;
  coord_t                   ly0_r;
  coord_t                   cx0_r;
  coord_t                   cy0_r;

  logic signed [POS_BITS:0] lp;
  logic signed [POS_BITS:0] lq;
  logic signed [POS_BITS:0] cp;
  logic signed [POS_BITS:0] cq;

  assign lp = (($signed({i_u[POS_BITS-1], i_u}) + 2) >>> 2);
  assign lq = (($signed({i_v[POS_BITS-1], i_v}) + 2) >>> 2);
  assign cp = (($signed({i_u[POS_BITS-1], i_u}) + 4) >>> 3);
  assign cq = (($signed({i_v[POS_BITS-1], i_v}) + 4) >>> 3);

  always_ff @(posedge i_clk) begin
    s1_r.hole       <= !i_ok || (i_code == '0);
    s1_r.outside    <= i_tag.outside;
    s1_r.csite      <= !i_x_odd && !i_y_odd;
    s1_r.sel        <= i_tag.sel;
    s1_r.row_last   <= i_tag.row_last;
    s1_r.frame_last <= i_tag.frame_last;
    par_r[0]        <= i_y_odd;
    s1_r.lfx        <= lp[FRAC-1:0];
    s1_r.lfy        <= lq[FRAC-1:0];
    s1_r.cfx        <= cp[FRAC-1:0];
    s1_r.cfy        <= cq[FRAC-1:0];
    lx0_r           <= COORD'(lp >>> FRAC);
    ly0_r           <= COORD'(lq >>> FRAC);
    cx0_r           <= COORD'(cp >>> FRAC);
    cy0_r           <= COORD'(cq >>> FRAC);
  end

  // ==========================================================================
  // Stage 2: edge clamping
  // ==========================================================================
  side_t s2_r;
  logic [X_BITS-1:0] lc0_r;
  logic [X_BITS-1:0] lc1_r;
  logic [Y_BITS-1:0] lr0_r;
  logic [Y_BITS-1:0] lr1_r;
  logic [X_BITS-2:0] cc0_r;
  logic [X_BITS-2:0] cc1_r;
  logic [Y_BITS-2:0] cr0_r;
  logic [Y_BITS-2:0] cr1_r;

  // The compare against size and the subtract run side by side
  function automatic coord_t clamp(input coord_t index, input coord_t size);
    if (index < 0) begin
      return '0;
    end else if (index >= size) begin
      return size - 1;
    end
    return index;
  endfunction

  coord_t width;
  coord_t height;

  assign width  = COORD'(i_bank[s1_r.sel].job.width);
  assign height = COORD'(i_bank[s1_r.sel].job.height);

  always_ff @(posedge i_clk) begin
    s2_r.hole       <= s1_r.hole;
    s2_r.outside    <= s1_r.outside;
    s2_r.csite      <= s1_r.csite;
    s2_r.sel        <= s1_r.sel;
    s2_r.row_last   <= s1_r.row_last;
    s2_r.frame_last <= s1_r.frame_last;
    s2_r.lfx        <= s1_r.lfx;
    s2_r.lfy        <= s1_r.lfy;
    s2_r.cfx        <= s1_r.cfx;
    s2_r.cfy        <= s1_r.cfy;
    par_r[1]        <= par_r[0];
    lc0_r           <= X_BITS'(clamp(lx0_r, width));
    lc1_r           <= X_BITS'(clamp(lx0_r + 1, width));
    lr0_r           <= Y_BITS'(clamp(ly0_r, height));
    lr1_r           <= Y_BITS'(clamp(ly0_r + 1, height));
    cc0_r           <= (X_BITS - 1)'(clamp(cx0_r, width >>> 1));
    cc1_r           <= (X_BITS - 1)'(clamp(cx0_r + 1, width >>> 1));
    cr0_r           <= (Y_BITS - 1)'(clamp(cy0_r, height >>> 1));
    cr1_r           <= (Y_BITS - 1)'(clamp(cy0_r + 1, height >>> 1));
  end

  // ==========================================================================
  // Stage 3: row offsets and words
  // ==========================================================================
  // Rows count from the output row's oldest held row, whose window sits in
  // the table entry of the row's parity.
  typedef logic signed [REL-1:0] rel_t;

  side_t                         s3_r;
  /* verilator lint_off UNUSEDSIGNAL */
  rev_win_t                      win;
  /* verilator lint_on UNUSEDSIGNAL */
  rel_t                          ld0_r;
  rel_t                          ld1_r;
  rel_t                          cd0_r;
  rel_t                          cd1_r;
  rel_t                          lhi3_r;
  rel_t                          clo3_r;
  rel_t                          chi3_r;
  logic     [ TEX_SLOT_BITS-1:0] lslot3_r;
  logic     [TEX_CSLOT_BITS-1:0] cslot3_r;
  logic     [ WORD_IDX_BITS-1:0] lword_r;
  logic     [ WORD_IDX_BITS-1:0] cword_r;
  logic     [               3:0] lcol0_r;
  logic     [               3:0] lcol1_r;
  logic                          lnext_r;
  logic     [               2:0] ccol0_r;
  logic     [               2:0] ccol1_r;
  logic                          cnext_r;

  assign win = i_win[par_r[1]];

  always_ff @(posedge i_clk) begin
    s3_r.hole       <= s2_r.hole;
    s3_r.outside    <= s2_r.outside;
    s3_r.csite      <= s2_r.csite;
    s3_r.sel        <= s2_r.sel;
    s3_r.row_last   <= s2_r.row_last;
    s3_r.frame_last <= s2_r.frame_last;
    s3_r.lfx        <= s2_r.lfx;
    s3_r.lfy        <= s2_r.lfy;
    s3_r.cfx        <= s2_r.cfx;
    s3_r.cfy        <= s2_r.cfy;
    lslot3_r        <= win.lslot;
    cslot3_r        <= win.cslot;
    lhi3_r          <= rel_t'(win.lhi);
    clo3_r          <= rel_t'(win.clo);
    chi3_r          <= rel_t'(win.chi);
    ld0_r           <= rel_t'(lr0_r) - rel_t'(win.lo);
    ld1_r           <= rel_t'(lr1_r) - rel_t'(win.lo);
    cd0_r           <= rel_t'(cr0_r) - rel_t'(win.lo[Y_BITS-1:1]);
    cd1_r           <= rel_t'(cr1_r) - rel_t'(win.lo[Y_BITS-1:1]);
    lword_r         <= WORD_IDX_BITS'(lc0_r >> 4);
    cword_r         <= WORD_IDX_BITS'(cc0_r >> 3);
    lcol0_r         <= lc0_r[3:0];
    lcol1_r         <= lc1_r[3:0];
    lnext_r         <= (lc1_r[X_BITS-1:4] != lc0_r[X_BITS-1:4]);
    ccol0_r         <= cc0_r[2:0];
    ccol1_r         <= cc1_r[2:0];
    cnext_r         <= (cc1_r[X_BITS-2:3] != cc0_r[X_BITS-2:3]);
  end

  // ==========================================================================
  // Stage 4: window check and slot sums
  // ==========================================================================
  typedef logic signed [LSLOT_SUM-1:0] lsum_t;
  typedef logic signed [CSLOT_SUM-1:0] csum_t;

  side_t                     s4_r;
  logic                      drop_r;
  lsum_t                     ls0_r;
  lsum_t                     ls1_r;
  csum_t                     cs0_r;
  csum_t                     cs1_r;
  logic  [WORD_IDX_BITS-1:0] lword4_r;
  logic  [WORD_IDX_BITS-1:0] cword4_r;
  logic  [              3:0] lcol0_4_r;
  logic  [              3:0] lcol1_4_r;
  logic                      lnext4_r;
  logic  [              2:0] ccol0_4_r;
  logic  [              2:0] ccol1_4_r;
  logic                      cnext4_r;

  // Luma rows lo-BAND-1 .. top+BAND+1, and on chroma sites CbCr rows
  // floor((lo-BAND-1)/2) .. floor((top+BAND+1)/2) + 1
  logic                      lwin_bad;
  logic                      cwin_bad;

  assign lwin_bad = (ld0_r < -rel_t'(LWIN)) || (ld1_r > lhi3_r);
  assign cwin_bad = s3_r.csite && ((cd0_r < clo3_r) || (cd1_r > chi3_r));

  always_ff @(posedge i_clk) begin
    s4_r.hole       <= s3_r.hole;
    s4_r.outside    <= s3_r.outside;
    s4_r.csite      <= s3_r.csite;
    s4_r.sel        <= s3_r.sel;
    s4_r.row_last   <= s3_r.row_last;
    s4_r.frame_last <= s3_r.frame_last;
    s4_r.lfx        <= s3_r.lfx;
    s4_r.lfy        <= s3_r.lfy;
    s4_r.cfx        <= s3_r.cfx;
    s4_r.cfy        <= s3_r.cfy;
    drop_r          <= !s3_r.hole && (lwin_bad || cwin_bad);
    ls0_r           <= lsum_t'(lslot3_r) + lsum_t'(ld0_r);
    ls1_r           <= lsum_t'(lslot3_r) + lsum_t'(ld1_r);
    cs0_r           <= csum_t'(cslot3_r) + csum_t'(cd0_r);
    cs1_r           <= csum_t'(cslot3_r) + csum_t'(cd1_r);
    lword4_r        <= lword_r;
    cword4_r        <= cword_r;
    lcol0_4_r       <= lcol0_r;
    lcol1_4_r       <= lcol1_r;
    lnext4_r        <= lnext_r;
    ccol0_4_r       <= ccol0_r;
    ccol1_4_r       <= ccol1_r;
    cnext4_r        <= cnext_r;
  end

  // ==========================================================================
  // Stage 5: ring wrap and request
  // ==========================================================================
  // The widest window, ZROWS + 2 * BAND + 2 rows, is shorter than the ring,
  // so one correction in either direction gives the slot.
  function automatic logic [TEX_SLOT_BITS-1:0] lwrap(input lsum_t sum);
    if (sum < 0) begin
      return TEX_SLOT_BITS'(sum + lsum_t'(TEX_ROWS));
    end else if (sum >= lsum_t'(TEX_ROWS)) begin
      return TEX_SLOT_BITS'(sum - lsum_t'(TEX_ROWS));
    end
    return TEX_SLOT_BITS'(sum);
  endfunction

  function automatic logic [TEX_CSLOT_BITS-1:0] cwrap(input csum_t sum);
    if (sum < 0) begin
      return TEX_CSLOT_BITS'(sum + csum_t'(TEX_CROWS));
    end else if (sum >= csum_t'(TEX_CROWS)) begin
      return TEX_CSLOT_BITS'(sum - csum_t'(TEX_CROWS));
    end
    return TEX_CSLOT_BITS'(sum);
  endfunction

  side_t s5_r;
  logic  lread;

  assign lread = valid_r[4] && !s4_r.hole && !drop_r;

  logic                      lvalid_r;
  logic                      cvalid_r;
  logic [ TEX_SLOT_BITS-1:0] lslot0_r;
  logic [ TEX_SLOT_BITS-1:0] lslot1_r;
  logic [TEX_CSLOT_BITS-1:0] cslot0_r;
  logic [TEX_CSLOT_BITS-1:0] cslot1_r;
  logic [ WORD_IDX_BITS-1:0] lword5_r;
  logic [ WORD_IDX_BITS-1:0] cword5_r;
  logic                      win_drop_r;

  logic [ TEX_SLOT_BITS-1:0] lslot0_nxt;
  logic [ TEX_SLOT_BITS-1:0] lslot1_nxt;
  logic [TEX_CSLOT_BITS-1:0] cslot0_nxt;
  logic [TEX_CSLOT_BITS-1:0] cslot1_nxt;

  assign lslot0_nxt = lwrap(ls0_r);
  assign lslot1_nxt = lwrap(ls1_r);
  assign cslot0_nxt = cwrap(cs0_r);
  assign cslot1_nxt = cwrap(cs1_r);

  // Bank copies of the request
  // Every bank of the texture band gets its own kept enable and address
  // register. One shared register drove the macro pins of all four luma
  // banks of a reader and missed the clock at the layout build.
  (* keep *)tex_banks_t                                lren_r;
  (* keep *)tex_banks_t                                cren_r;
  (* keep *)logic       [1:0][1:0][TEX_LADDR_BITS-1:0] laddr_r;
  (* keep *)logic       [1:0][1:0][TEX_CADDR_BITS-1:0] caddr_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      lvalid_r   <= 1'b0;
      cvalid_r   <= 1'b0;
      lren_r     <= '0;
      cren_r     <= '0;
      win_drop_r <= 1'b0;
    end else begin
      lvalid_r   <= lread;
      cvalid_r   <= lread && s4_r.csite;
      lren_r     <= {4{lread}};
      cren_r     <= {4{lread && s4_r.csite}};
      win_drop_r <= valid_r[4] && drop_r;
    end
  end

  always_ff @(posedge i_clk) begin
    for (int row_par = 0; row_par < 2; row_par++) begin
      for (int word_par = 0; word_par < 2; word_par++) begin
        laddr_r[row_par][word_par] <= tex_laddr(
            lslot0_nxt, lslot1_nxt, lword4_r, 1'(row_par), 1'(word_par)
        );
        caddr_r[row_par][word_par] <= tex_caddr(
            cslot0_nxt, cslot1_nxt, cword4_r, 1'(row_par), 1'(word_par)
        );
      end
    end
  end

  always_ff @(posedge i_clk) begin
    s5_r.hole       <= s4_r.hole || drop_r;
    s5_r.outside    <= s4_r.outside;
    s5_r.csite      <= s4_r.csite;
    s5_r.sel        <= s4_r.sel;
    s5_r.row_last   <= s4_r.row_last;
    s5_r.frame_last <= s4_r.frame_last;
    s5_r.lfx        <= s4_r.lfx;
    s5_r.lfy        <= s4_r.lfy;
    s5_r.cfx        <= s4_r.cfx;
    s5_r.cfy        <= s4_r.cfy;
    lslot0_r        <= lslot0_nxt;
    lslot1_r        <= lslot1_nxt;
    lword5_r        <= lword4_r;
    cslot0_r        <= cslot0_nxt;
    cslot1_r        <= cslot1_nxt;
    cword5_r        <= cword4_r;
    o_lcol0         <= lcol0_4_r;
    o_lcol1         <= lcol1_4_r;
    o_lnext         <= lnext4_r;
    o_ccol0         <= ccol0_4_r;
    o_ccol1         <= ccol1_4_r;
    o_cnext         <= cnext4_r;
  end

  always_comb begin
    o_req        = '0;
    o_req.lvalid = lvalid_r;
    o_req.lslot0 = lslot0_r;
    o_req.lslot1 = lslot1_r;
    o_req.lword  = lword5_r;
    o_req.cvalid = cvalid_r;
    o_req.cslot0 = cslot0_r;
    o_req.cslot1 = cslot1_r;
    o_req.cword  = cword5_r;
    o_req.lren   = lren_r;
    o_req.laddr  = laddr_r;
    o_req.cren   = cren_r;
    o_req.caddr  = caddr_r;
  end

  assign o_win_drop   = win_drop_r && i_rst_n;
  assign o_valid      = valid_r[5];
  assign o_hole       = s5_r.hole;
  assign o_outside    = s5_r.outside;
  assign o_csite      = s5_r.csite;
  assign o_sel        = s5_r.sel;
  assign o_row_last   = s5_r.row_last;
  assign o_frame_last = s5_r.frame_last;
  assign o_lfx        = s5_r.lfx;
  assign o_lfy        = s5_r.lfy;
  assign o_cfx        = s5_r.cfx;
  assign o_cfy        = s5_r.cfy;

  // ==========================================================================
  // Assertions
  // ==========================================================================
`ifndef SYNTHESIS
  a_lfoot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    valid_r[2] |-> ((lr1_r == lr0_r) || (lr1_r == lr0_r + 1'b1)))
  else $error("luma footprint rows not adjacent");
  a_cfoot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    valid_r[2] |-> ((cr1_r == cr0_r) || (cr1_r == cr0_r + 1'b1)))
  else $error("CbCr footprint rows not adjacent");
  a_outside_hole :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (o_valid && o_outside) |-> (o_hole && !o_req.lvalid))
  else $error("outside pixel reads the band");
  a_drop_read :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_win_drop |-> !o_req.lvalid)
  else $error("dropped pixel reads the band");
`endif

endmodule
