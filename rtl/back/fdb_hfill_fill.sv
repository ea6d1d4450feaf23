// ============================================================================
// fdb_hfill_fill.sv : hole filler run tracking and pixel fill
// ============================================================================

module fdb_hfill_fill
  import fdb_pkg::*;
  import fdb_back_pkg::*;
(
    input  logic                 i_clk,
    input  logic                 i_rst_n,
    input  logic                 i_valid,
    input  logic    [X_BITS-1:0] i_x,
    input  logic                 i_first,
    input  logic                 i_site,
    input  logic                 i_up_row,
    input  logic                 i_down1_row,
    input  logic                 i_down2_row,
    input  epix_t                i_centre,
    // Chroma one row below and the outside bits below are never read.
    /* verilator lint_off UNUSEDSIGNAL */
    input  epix_t                i_down1,
    input  epix_t                i_down2,
    /* verilator lint_on UNUSEDSIGNAL */
    input  yabove_t              i_up,
    input  cabove_t              i_cup,
    input  yrun_t                i_yrun,
    output logic                 o_yrun_pop,
    input  crun_t                i_crun,
    output logic                 o_crun_pop,
    input  logic    [       2:0] i_narrow,
    input  logic    [       2:0] i_cnarrow,
    input  qdepth_t              i_bg_thr,
    output logic                 o_valid,
    output logic    [X_BITS-1:0] o_x,
    output logic                 o_site,
    output logic                 o_outside,
    output opix_t                o_pix,
    output qdepth_t              o_q
);

  localparam int DELAY = FILL_INTERP_LAT;
  localparam int LIM_BITS = X_BITS + 1;
  localparam logic [PIX_BITS-1:0] CHROMA_ZERO = PIX_BITS'(512);

  typedef enum logic [1:0] {
    WIDE_UP    = 2'd0,
    WIDE_LEFT  = 2'd1,
    WIDE_RIGHT = 2'd2,
    WIDE_BACK  = 2'd3
  } wide_e;

  // ==========================================================================
  // Stage 1: run tracking
  // ==========================================================================
  // Luma run
  logic              hole;
  logic              has_left;
  logic              has_right;
  logic   [X_BITS:0] len;
  // Only narrow runs read the distances, which are then 1 to 4.
  /* verilator lint_off UNUSEDSIGNAL */
  logic   [X_BITS:0] dist_left;
  logic   [X_BITS:0] dist_right;
  /* verilator lint_on UNUSEDSIGNAL */
  yfill_t            left_now;
  yfill_t            right;

  // An outside pixel is no hole and no border. A run next to one is
  // tracked as a run that meets the frame edge.
  assign hole = !i_centre.valid && !i_centre.outside;

  fdb_hfill_track #(
      .LEN_BITS (X_BITS + 1),
      .DATA_BITS($bits(yfill_t))
  ) u_track_y (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_step         (i_valid),
      .i_first        (i_first),
      .i_hole         (hole),
      .i_outside      (i_centre.outside),
      .i_data         ({i_centre.y, i_centre.q}),
      .i_rec_has_right(i_yrun.has_right),
      .i_rec_len      (i_yrun.len),
      .i_rec_data     ({i_yrun.y, i_yrun.q}),
      .o_pop          (o_yrun_pop),
      .o_has_left     (has_left),
      .o_has_right    (has_right),
      .o_len          (len),
      .o_dist_left    (dist_left),
      .o_dist_right   (dist_right),
      .o_left         (left_now),
      .o_right        (right)
  );

  // Chroma run, advanced on chroma sites only
  logic                site;
  logic                chas_left;
  logic                chas_right;
  logic   [X_BITS-1:0] clen;
  /* verilator lint_off UNUSEDSIGNAL */
  logic   [X_BITS-1:0] cdist_left;
  logic   [X_BITS-1:0] cdist_right;
  /* verilator lint_on UNUSEDSIGNAL */
  cfill_t              cleft_now;
  cfill_t              cright;

  assign site = i_valid && i_site;

  fdb_hfill_track #(
      .LEN_BITS (X_BITS),
      .DATA_BITS($bits(cfill_t))
  ) u_track_c (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_step         (site),
      .i_first        (i_first),
      .i_hole         (hole),
      .i_outside      (i_centre.outside),
      .i_data         ({i_centre.cb, i_centre.cr, i_centre.q}),
      .i_rec_has_right(i_crun.has_right),
      .i_rec_len      (i_crun.len),
      .i_rec_data     ({i_crun.cb, i_crun.cr, i_crun.q}),
      .o_pop          (o_crun_pop),
      .o_has_left     (chas_left),
      .o_has_right    (chas_right),
      .o_len          (clen),
      .o_dist_left    (cdist_left),
      .o_dist_right   (cdist_right),
      .o_left         (cleft_now),
      .o_right        (cright)
  );

  // ==========================================================================
  // Stage 2: candidates and fill class
  // ==========================================================================
  logic                                                       e2_valid_r;
  logic    [    X_BITS-1:0]                                   e2_x_r;
  logic                                                       e2_site_r;
  logic                                                       e2_hole_r;
  epix_t                                                      e2_centre_r;
  logic                                                       e2_narrow_r;
  wide_e                                                      e2_wide_r;
  logic                                                       e2_up_r;
  yfill_t                                                     e2_left_r;
  yfill_t                                                     e2_right_r;
  yfill_t                                                     e2_above_r;
  logic                                                       e2_cnarrow_r;
  wide_e                                                      e2_cwide_r;
  cfill_t                                                     e2_cleft_r;
  cfill_t                                                     e2_cright_r;
  pix_t                                                       e2_cabove_cb_r;
  pix_t                                                       e2_cabove_cr_r;
  logic    [FILL_CANDS-1:0]                                   e2_present_r;
  logic    [FILL_CANDS-1:0][FILL_DIST_BITS-1:0]               e2_dist_r;
  qdepth_t [FILL_CANDS-1:0]                                   e2_q_r;
  logic    [FILL_CANDS-1:0][               0:0][PIX_BITS-1:0] e2_val_r;
  logic    [FILL_CANDS-1:0]                                   e2_cpresent_r;
  logic    [FILL_CANDS-1:0][FILL_DIST_BITS-1:0]               e2_cdist_r;
  qdepth_t [FILL_CANDS-1:0]                                   e2_cq_r;
  logic    [FILL_CANDS-1:0][               1:0][PIX_BITS-1:0] e2_cval_r;

  function automatic wide_e wide_class(input logic has_l, input logic has_r);
    if (!has_l && !has_r) begin
      return WIDE_UP;
    end
    if (!has_l) begin
      return WIDE_RIGHT;
    end
    if (!has_r) begin
      return WIDE_LEFT;
    end
    return WIDE_BACK;
  endfunction

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      e2_valid_r <= 1'b0;
    end else begin
      e2_valid_r <= i_valid;
    end
  end

  // Candidates
  // Outside pixels have a clear valid bit, so neither row below offers
  // one. The filled row above is black there and is no candidate either.
  always_ff @(posedge i_clk) begin
    logic   up_ok;
    logic   cup_ok;
    logic   down1_ok;
    logic   down2_ok;
    yfill_t below;

    up_ok    = i_up_row && !i_up.outside;
    cup_ok   = i_up_row && !i_cup.outside;
    down1_ok = i_down1_row && i_down1.valid;
    down2_ok = i_down2_row && i_down2.valid;
    below.y  = down1_ok ? i_down1.y : i_down2.y;
    below.q  = down1_ok ? i_down1.q : i_down2.q;

    e2_x_r <= i_x;
    e2_site_r <= i_site;
    e2_hole_r <= hole;
    e2_centre_r <= i_centre;
    e2_up_r <= i_up_row;
    e2_above_r.y <= i_up.y;
    e2_above_r.q <= i_up.q;
    e2_cabove_cb_r <= i_cup.cb;
    e2_cabove_cr_r <= i_cup.cr;

    // Luma
    e2_narrow_r <= has_left && has_right && (len <= LIM_BITS'(i_narrow));
    e2_wide_r <= wide_class(has_left, has_right);
    e2_left_r <= left_now;
    e2_right_r <= right;

    e2_present_r <= {down1_ok || down2_ok, up_ok, 1'b1, 1'b1};
    e2_dist_r[0] <= FILL_DIST_BITS'(dist_left);
    e2_dist_r[1] <= FILL_DIST_BITS'(dist_right);
    e2_dist_r[2] <= FILL_DIST_BITS'(1);
    e2_dist_r[3] <= down1_ok ? FILL_DIST_BITS'(1) : FILL_DIST_BITS'(2);
    // Absent candidates are zeroed so that no unknown RAM word reaches the
    // weighted sums, where a zero weight would not mask it in simulation.
    e2_q_r[0] <= left_now.q;
    e2_q_r[1] <= right.q;
    e2_q_r[2] <= up_ok ? i_up.q : '0;
    e2_q_r[3] <= (down1_ok || down2_ok) ? below.q : '0;
    e2_val_r[0] <= left_now.y;
    e2_val_r[1] <= right.y;
    e2_val_r[2] <= up_ok ? i_up.y : '0;
    e2_val_r[3] <= (down1_ok || down2_ok) ? below.y : '0;

    // Chroma
    e2_cnarrow_r <= chas_left && chas_right && (clen <= X_BITS'(i_cnarrow));
    e2_cwide_r <= wide_class(chas_left, chas_right);
    e2_cleft_r <= cleft_now;
    e2_cright_r <= cright;
    e2_cpresent_r <= {down2_ok, cup_ok, 1'b1, 1'b1};
    e2_cdist_r <= {
      FILL_DIST_BITS'(1),
      FILL_DIST_BITS'(1),
      FILL_DIST_BITS'(cdist_right),
      FILL_DIST_BITS'(cdist_left)
    };
    e2_cq_r[0] <= cleft_now.q;
    e2_cq_r[1] <= cright.q;
    e2_cq_r[2] <= cup_ok ? i_cup.q : '0;
    e2_cq_r[3] <= down2_ok ? i_down2.q : '0;
    e2_cval_r[0] <= {cleft_now.cr, cleft_now.cb};
    e2_cval_r[1] <= {cright.cr, cright.cb};
    e2_cval_r[2] <= cup_ok ? {i_cup.cr, i_cup.cb} : '0;
    e2_cval_r[3] <= down2_ok ? {i_down2.cr, i_down2.cb} : '0;
  end

  // ==========================================================================
  // Narrow fill
  // ==========================================================================
  logic    [0:0][PIX_BITS-1:0] interp_y;
  qdepth_t                     interp_q;
  logic    [1:0][PIX_BITS-1:0] interp_c;
  // The chroma fill keeps the depth of the luma fill at its site.
  /* verilator lint_off UNUSEDSIGNAL */
  qdepth_t                     interp_cq;
  /* verilator lint_on UNUSEDSIGNAL */

  fdb_hfill_interp #(
      .NCH(1)
  ) u_interp_y (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_valid  (e2_valid_r),
      .i_present(e2_present_r),
      .i_dist   (e2_dist_r),
      .i_q      (e2_q_r),
      .i_val    (e2_val_r),
      .i_bg_thr (i_bg_thr),
      .o_val    (interp_y),
      .o_qmin   (interp_q)
  );

  fdb_hfill_interp #(
      .NCH(2)
  ) u_interp_c (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_valid  (e2_valid_r),
      .i_present(e2_cpresent_r),
      .i_dist   (e2_cdist_r),
      .i_q      (e2_cq_r),
      .i_val    (e2_cval_r),
      .i_bg_thr (i_bg_thr),
      .o_val    (interp_c),
      .o_qmin   (interp_cq)
  );

  // ==========================================================================
  // Stage 3: pass-through and wide fill
  // ==========================================================================
  typedef struct packed {
    logic [X_BITS-1:0] x;
    logic              site;
    logic              outside;
    logic              use_interp;
    logic              use_cinterp;
    pix_t              y;
    qdepth_t           q;
    pix_t              cb;
    pix_t              cr;
  } direct_t;

  direct_t             direct;
  direct_t             delay_r       [DELAY];
  logic    [DELAY-1:0] delay_valid_r;

  always_comb begin
    yfill_t border;
    pix_t   cborder_cb;
    pix_t   cborder_cr;
    logic   left_back;
    logic   cleft_back;

    left_back  = e2_left_r.q < e2_right_r.q;
    cleft_back = e2_cleft_r.q < e2_cright_r.q;

    unique case (e2_wide_r)
      WIDE_UP:    border = e2_up_r ? e2_above_r : '0;
      WIDE_LEFT:  border = e2_left_r;
      WIDE_RIGHT: border = e2_right_r;
      default:    border = left_back ? e2_left_r : e2_right_r;
    endcase

    unique case (e2_cwide_r)
      WIDE_UP: begin
        cborder_cb = e2_up_r ? e2_cabove_cb_r : CHROMA_ZERO;
        cborder_cr = e2_up_r ? e2_cabove_cr_r : CHROMA_ZERO;
      end
      WIDE_LEFT: begin
        cborder_cb = e2_cleft_r.cb;
        cborder_cr = e2_cleft_r.cr;
      end
      WIDE_RIGHT: begin
        cborder_cb = e2_cright_r.cb;
        cborder_cr = e2_cright_r.cr;
      end
      default: begin
        cborder_cb = cleft_back ? e2_cleft_r.cb : e2_cright_r.cb;
        cborder_cr = cleft_back ? e2_cleft_r.cr : e2_cright_r.cr;
      end
    endcase

    direct             = '0;
    direct.x           = e2_x_r;
    direct.site        = e2_site_r;
    direct.outside     = e2_centre_r.outside;
    direct.use_interp  = e2_hole_r && e2_narrow_r;
    direct.use_cinterp = e2_hole_r && e2_cnarrow_r;
    if (e2_centre_r.valid) begin
      direct.y  = e2_centre_r.y;
      direct.q  = e2_centre_r.q;
      direct.cb = e2_centre_r.cb;
      direct.cr = e2_centre_r.cr;
    end else if (e2_centre_r.outside) begin
      direct.cb = CHROMA_ZERO;
      direct.cr = CHROMA_ZERO;
    end else begin
      direct.y  = border.y;
      direct.q  = border.q;
      direct.cb = cborder_cb;
      direct.cr = cborder_cr;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      delay_valid_r <= '0;
    end else begin
      delay_valid_r <= {delay_valid_r[DELAY-2:0], e2_valid_r};
    end
  end

  always_ff @(posedge i_clk) begin
    delay_r[0] <= direct;
    for (int s = 1; s < DELAY; s++) begin
      delay_r[s] <= delay_r[s-1];
    end
  end

  // ==========================================================================
  // Final selection
  // ==========================================================================
  direct_t last;

  assign last      = delay_r[DELAY-1];
  assign o_valid   = delay_valid_r[DELAY-1];
  assign o_x       = last.x;
  assign o_site    = last.site;
  assign o_outside = last.outside;

  always_comb begin
    o_pix   = '0;
    o_pix.y = last.use_interp ? interp_y[0] : last.y;
    o_q     = last.use_interp ? interp_q : last.q;
    if (last.site) begin
      o_pix.cb = last.use_cinterp ? interp_c[0] : last.cb;
      o_pix.cr = last.use_cinterp ? interp_c[1] : last.cr;
    end
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================
`ifndef SYNTHESIS
  a_narrow_dist :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (e2_valid_r && e2_hole_r && e2_narrow_r)
    |-> (e2_dist_r[0] inside {[1:4]}) && (e2_dist_r[1] inside {[1:4]}))
  else $error("narrow fill distance out of range");
  a_outside_black :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (o_valid && o_outside)
    |-> (o_pix.y == '0) && (o_q == '0) && (o_pix.cb == (o_site ? CHROMA_ZERO : '0))
        && (o_pix.cr == (o_site ? CHROMA_ZERO : '0)))
  else $error("outside pixel not written black");
  a_outside_class :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_valid |-> !(i_centre.valid && i_centre.outside))
  else $error("pixel both outside and valid");
`endif

endmodule
