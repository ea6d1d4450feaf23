// ============================================================================
// fdb_rev.sv : reverse texture warper of one eye and reference
// ============================================================================

module fdb_rev
  import fdb_pkg::*;
  import fdb_rev_pkg::*;
#(
    parameter int INDEX = 0
) (
    input logic i_clk,
    input logic i_rst_n,

    input bank_t  [            1:0] i_bank,
    input strip_t [STRIP_SLOTS-1:0] i_strip,

    input  logic   i_seed_valid,
    output logic   o_seed_ready,
    input  mitem_t i_seed,

    output logic                   o_zr_en,
    output logic  [ZSLOT_BITS-1:0] o_zr_slot,
    output logic  [    X_BITS-1:0] o_zr_x,
    input  code_t                  i_zr_code,
    input  logic                   i_zr_tag,
    input  logic  [  ROW_BITS-1:0] i_zr_rows,
    input  logic  [  DIM_BITS-1:0] i_zr_cols,
    output logic  [  ROW_BITS-1:0] o_zr_release,

    output logic  o_pix_valid,
    input  logic  i_pix_ready,
    output epix_t o_pix,

    output logic o_win_drop,
    output logic o_win_drop_bank,
    output logic o_mesh_drop,
    output logic o_mesh_drop_bank,

    output tex_req_t                  o_tex_req,
    input  tex_rsp_t                  i_tex_rsp,
    output tex_need_t                 o_tex_need,
    input  logic      [ ROW_BITS-1:0] i_tex_rows,
    input  logic      [CROW_BITS-1:0] i_tex_crows
);

  localparam int TEX_LAT = REV_ADDR_LAT + TBAND_LAT + REV_INTERP_LAT;
  localparam int ALIGN_LAT = REV_Q_LAT - TEX_LAT;
  localparam int SIDE_LAT = REV_Q_LAT - REV_ADDR_LAT;
  localparam int EYE = INDEX / 2;

  logic                      pop;

  // ==========================================================================
  // Frame and row control
  // ==========================================================================
  logic                      row_valid;
  logic     [    Y_BITS-1:0] row_y;
  map_t     [           1:0] row_map;
  logic                      row_done;
  logic                      walk_take;
  logic     [    X_BITS-1:0] walk_x;
  logic                      walk_cell_first;
  rev_tag_t                  walk_tag;
  mseed_t                    walk_seed;
  logic                      walk_seed_send;
  logic                      walk_lit;
  logic     [    Y_BITS-1:0] walk_lo;
  logic     [    Y_BITS-1:0] walk_top;
  logic     [ZSLOT_BITS-1:0] walk_zslot;
  logic     [  DIM_BITS-1:0] walk_width;
  logic     [  DIM_BITS-1:0] walk_height;
  logic     [  ROW_BITS-1:0] walk_base;
  rev_win_t [           1:0] win;

  fdb_rev_row #(
      .INDEX(INDEX)
  ) u_row (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_bank      (i_bank),
      .i_strip     (i_strip),
      .i_seed_valid(i_seed_valid),
      .o_seed_ready(o_seed_ready),
      .i_seed      (i_seed),
      .i_zr_rows   (i_zr_rows),
      .i_zr_cols   (i_zr_cols),
      .o_zr_release(o_zr_release),
      .i_tex_rows  (i_tex_rows),
      .i_tex_crows (i_tex_crows),
      .o_tex_need  (o_tex_need),
      .i_pop       (pop),
      .i_row_done  (row_done),
      .o_row_valid (row_valid),
      .o_row_y     (row_y),
      .o_map       (row_map),
      .o_take      (walk_take),
      .o_x         (walk_x),
      .o_cell_first(walk_cell_first),
      .o_tag       (walk_tag),
      .o_seed      (walk_seed),
      .o_seed_send (walk_seed_send),
      .o_lit       (walk_lit),
      .o_lo        (walk_lo),
      .o_top       (walk_top),
      .o_zslot     (walk_zslot),
      .o_width     (walk_width),
      .o_height    (walk_height),
      .o_base      (walk_base),
      .o_win       (win)
  );

  // ==========================================================================
  // Output pixel positions and filtered codes
  // ==========================================================================
  logic                  in_valid;
  logic     [X_BITS-1:0] in_x;
  code_t                 in_code;
  rev_tag_t              in_tag;
  logic                  in_cell_first;
  logic                  in_seed_valid;
  mseed_t                in_seed;
  logic                  in_row_valid;

  fdb_rev_pix #(
      .INDEX(INDEX)
  ) u_pix (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_take          (walk_take),
      .i_x             (walk_x),
      .i_cell_first    (walk_cell_first),
      .i_tag           (walk_tag),
      .i_seed          (walk_seed),
      .i_seed_send     (walk_seed_send),
      .i_row_valid     (row_valid),
      .i_lit           (walk_lit),
      .i_lo            (walk_lo),
      .i_top           (walk_top),
      .i_zslot         (walk_zslot),
      .i_width         (walk_width),
      .i_height        (walk_height),
      .i_base          (walk_base),
      .o_zr_en         (o_zr_en),
      .o_zr_slot       (o_zr_slot),
      .o_zr_x          (o_zr_x),
      .i_zr_code       (i_zr_code),
      .i_zr_tag        (i_zr_tag),
      .i_zr_rows       (i_zr_rows),
      .i_zr_cols       (i_zr_cols),
      .i_zr_release    (o_zr_release),
      .o_mesh_drop     (o_mesh_drop),
      .o_mesh_drop_bank(o_mesh_drop_bank),
      .o_valid         (in_valid),
      .o_x             (in_x),
      .o_code          (in_code),
      .o_tag           (in_tag),
      .o_cell_first    (in_cell_first),
      .o_seed_valid    (in_seed_valid),
      .o_seed          (in_seed),
      .o_row_valid     (in_row_valid)
  );

  // ==========================================================================
  // Reverse map evaluation
  // ==========================================================================
  logic                           ev_valid;
  logic                           ev_ok;
  pos_t                           ev_u;
  pos_t                           ev_v;
  // The guard bits serve only the forward warper's target rounding
  /* verilator lint_off UNUSEDSIGNAL */
  logic                           ev_u_guard;
  logic                           ev_v_guard;
  /* verilator lint_on UNUSEDSIGNAL */
  logic signed [    MAP_BITS-1:0] ev_w;
  code_t                          ev_code;
  // Only the parities of the evaluator's output pixel are used
  /* verilator lint_off UNUSEDSIGNAL */
  logic        [      X_BITS-1:0] ev_x;
  logic        [      Y_BITS-1:0] ev_y;
  /* verilator lint_on UNUSEDSIGNAL */
  logic        [REV_TAG_BITS-1:0] ev_tag_bits;
  rev_tag_t                       ev_tag;

  fdb_proj #(
      .TAG_BITS(REV_TAG_BITS),
      .INDEX   (4 + INDEX),
      .MESH    (1)
  ) u_proj (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_map       (row_map),
      .i_row_valid (in_row_valid),
      .i_row_y     (row_y),
      .i_seed_valid(in_seed_valid),
      .i_seed      (in_seed),
      .i_cell_first(in_cell_first),
      .i_valid     (in_valid),
      .i_x         (in_x),
      .i_code      (in_code),
      .i_tag       (in_tag),
      .o_valid     (ev_valid),
      .o_ok        (ev_ok),
      .o_u         (ev_u),
      .o_v         (ev_v),
      .o_u_guard   (ev_u_guard),
      .o_v_guard   (ev_v_guard),
      .o_w         (ev_w),
      .o_code      (ev_code),
      .o_x         (ev_x),
      .o_y         (ev_y),
      .o_tag       (ev_tag_bits)
  );

  assign ev_tag = rev_tag_t'(ev_tag_bits);

  // ==========================================================================
  // Footprint addresses
  // ==========================================================================
  logic       ad_valid;
  logic       ad_hole;
  logic       ad_outside;
  logic       ad_csite;
  logic       ad_sel;
  logic       ad_row_last;
  logic       ad_frame_last;
  logic [5:0] ad_lfx;
  logic [5:0] ad_lfy;
  logic [3:0] ad_lcol0;
  logic [3:0] ad_lcol1;
  logic       ad_lnext;
  logic [5:0] ad_cfx;
  logic [5:0] ad_cfy;
  logic [2:0] ad_ccol0;
  logic [2:0] ad_ccol1;
  logic       ad_cnext;

  fdb_rev_addr u_addr (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_bank      (i_bank),
      .i_valid     (ev_valid),
      .i_ok        (ev_ok),
      .i_u         (ev_u),
      .i_v         (ev_v),
      .i_code      (ev_code),
      .i_x_odd     (ev_x[0]),
      .i_y_odd     (ev_y[0]),
      .i_tag       (ev_tag),
      .i_win       (win),
      .o_req       (o_tex_req),
      .o_valid     (ad_valid),
      .o_hole      (ad_hole),
      .o_outside   (ad_outside),
      .o_csite     (ad_csite),
      .o_sel       (ad_sel),
      .o_row_last  (ad_row_last),
      .o_frame_last(ad_frame_last),
      .o_lfx       (ad_lfx),
      .o_lfy       (ad_lfy),
      .o_lcol0     (ad_lcol0),
      .o_lcol1     (ad_lcol1),
      .o_lnext     (ad_lnext),
      .o_cfx       (ad_cfx),
      .o_cfy       (ad_cfy),
      .o_ccol0     (ad_ccol0),
      .o_ccol1     (ad_ccol1),
      .o_cnext     (ad_cnext),
      .o_win_drop  (o_win_drop)
  );

  assign o_win_drop_bank = ad_sel;

  // ==========================================================================
  // Eye inverse depth
  // ==========================================================================
  // The constants come from the slot of the strip that the pixel's tag
  // selects among the strips of its row.
  logic                                     q_valid;
  logic                                     q_hole;
  qdepth_t                                  q;
  logic    [STRIP_RUN_BITS-1:0]             ev_run;
  qconst_t [   STRIP_SLOTS-1:0]             slot_qc;
  logic    [               1:0][G_BITS-1:0] bank_g;

  assign ev_run = win[ev_y[0]].run[ev_tag.strip];
  assign bank_g = {i_bank[1].g, i_bank[0].g};

  always_comb begin
    for (int slot = 0; slot < STRIP_SLOTS; slot++) begin
      slot_qc[slot] = i_strip[slot].qc[EYE];
    end
  end

  fdb_rev_q u_q (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(ev_valid),
      .i_code (ev_code),
      .i_w    (ev_w),
      .i_sel  (ev_tag.sel),
      .i_slot (ev_run[STRIP_SLOT_BITS-1:0]),
      .i_qc   (slot_qc),
      .i_g    (bank_g),
      .o_valid(q_valid),
      .o_hole (q_hole),
      .o_q    (q)
  );

  // ==========================================================================
  // Bilinear sampling
  // ==========================================================================
  // Selection fields wait for the band's read latency
  typedef struct packed {
    logic [5:0] lfx;
    logic [5:0] lfy;
    logic [3:0] lcol0;
    logic [3:0] lcol1;
    logic       lnext;
    logic [5:0] cfx;
    logic [5:0] cfy;
    logic [2:0] ccol0;
    logic [2:0] ccol1;
    logic       cnext;
  } pick_t;

  pick_t pick_r[TBAND_LAT];

  always_ff @(posedge i_clk) begin
    pick_r[0] <= '{
        lfx: ad_lfx,
        lfy: ad_lfy,
        lcol0: ad_lcol0,
        lcol1: ad_lcol1,
        lnext: ad_lnext,
        cfx: ad_cfx,
        cfy: ad_cfy,
        ccol0: ad_ccol0,
        ccol1: ad_ccol1,
        cnext: ad_cnext
    };
    for (int stage = 1; stage < TBAND_LAT; stage++) begin
      pick_r[stage] <= pick_r[stage-1];
    end
  end

  pix_t ip_y;
  pix_t ip_cb;
  pix_t ip_cr;

  fdb_rev_interp u_interp (
      .i_clk  (i_clk),
      .i_rsp  (i_tex_rsp),
      .i_lfx  (pick_r[TBAND_LAT-1].lfx),
      .i_lfy  (pick_r[TBAND_LAT-1].lfy),
      .i_lcol0(pick_r[TBAND_LAT-1].lcol0),
      .i_lcol1(pick_r[TBAND_LAT-1].lcol1),
      .i_lnext(pick_r[TBAND_LAT-1].lnext),
      .i_cfx  (pick_r[TBAND_LAT-1].cfx),
      .i_cfy  (pick_r[TBAND_LAT-1].cfy),
      .i_ccol0(pick_r[TBAND_LAT-1].ccol0),
      .i_ccol1(pick_r[TBAND_LAT-1].ccol1),
      .i_cnext(pick_r[TBAND_LAT-1].cnext),
      .o_y    (ip_y),
      .o_cb   (ip_cb),
      .o_cr   (ip_cr)
  );

  // ==========================================================================
  // Alignment with the inverse depth
  // ==========================================================================
  typedef struct packed {
    logic hole;
    logic outside;
    logic csite;
  } side_t;

  logic  side_valid_r[ SIDE_LAT];
  side_t side_r      [ SIDE_LAT];
  pix_t  y_r         [ALIGN_LAT];
  pix_t  cb_r        [ALIGN_LAT];
  pix_t  cr_r        [ALIGN_LAT];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int stage = 0; stage < SIDE_LAT; stage++) begin
        side_valid_r[stage] <= 1'b0;
      end
    end else begin
      side_valid_r[0] <= ad_valid;
      for (int stage = 1; stage < SIDE_LAT; stage++) begin
        side_valid_r[stage] <= side_valid_r[stage-1];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    side_r[0] <= '{hole: ad_hole, outside: ad_outside, csite: ad_csite};
    y_r[0]    <= ip_y;
    cb_r[0]   <= ip_cb;
    cr_r[0]   <= ip_cr;
    for (int stage = 1; stage < SIDE_LAT; stage++) begin
      side_r[stage] <= side_r[stage-1];
    end
    for (int stage = 1; stage < ALIGN_LAT; stage++) begin
      y_r[stage]  <= y_r[stage-1];
      cb_r[stage] <= cb_r[stage-1];
      cr_r[stage] <= cr_r[stage-1];
    end
  end

  // ==========================================================================
  // Output pixel and FIFO
  // ==========================================================================
  epix_t out_pix;
  side_t out_side;
  logic out_valid;
  logic fifo_ready;
  logic fifo_valid;
  logic fifo_pop;
  epix_t fifo_pix;
  logic [$clog2(REV_FIFO_DEPTH + 1)-1:0] fifo_level;

  assign out_side  = side_r[SIDE_LAT-1];
  assign out_valid = side_valid_r[SIDE_LAT-1];

  always_comb begin
    out_pix = '0;
    if (out_side.outside) begin
      out_pix.outside = 1'b1;
    end else if (!out_side.hole && !q_hole) begin
      out_pix.valid = 1'b1;
      out_pix.y     = y_r[ALIGN_LAT-1];
      out_pix.q     = q;
      if (out_side.csite) begin
        out_pix.cb = cb_r[ALIGN_LAT-1];
        out_pix.cr = cr_r[ALIGN_LAT-1];
      end
    end
  end

  fdb_fifo #(
      .WIDTH($bits(epix_t)),
      .DEPTH(REV_FIFO_DEPTH)
  ) u_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(out_valid),
      .o_ready(fifo_ready),
      .i_data (out_pix),
      .o_valid(fifo_valid),
      .i_ready(fifo_pop),
      .o_data (fifo_pix),
      .o_level(fifo_level)
  );

  // Output register
  // The pixel leaves from a register that the FIFO refills in the cycle it is
  // taken, so the output still moves one pixel a clock. Credits follow the
  // FIFO alone.
  logic  pix_valid_r;
  epix_t pix_r;

  assign fifo_pop = !pix_valid_r || i_pix_ready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pix_valid_r <= 1'b0;
    end else if (fifo_pop) begin
      pix_valid_r <= fifo_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    if (fifo_valid && fifo_pop) begin
      pix_r <= fifo_pix;
    end
  end

  assign o_pix_valid = pix_valid_r && i_rst_n;
  assign o_pix       = pix_r;
  assign pop         = fifo_valid && fifo_pop;

  // Reads of a row have all issued once its last pixel leaves the address
  // stage, which frees the row's held rows for the next release.
  assign row_done    = ad_valid && ad_row_last;

  // ==========================================================================
  // Assertions
  // ==========================================================================
`ifndef SYNTHESIS
  initial begin
    assert (ALIGN_LAT >= 1 && SIDE_LAT >= 1)
    else $error("inverse depth path shorter than the texture path");
    assert (REV_FIFO_DEPTH >= REV_PIX_LAT + REV_Q_LAT + PROJ_LAT + 2)
    else $error("output FIFO too shallow for one pixel per clock");
    assert (REV_PIX_LAT + PROJ_LAT + REV_ADDR_LAT < 2 * CELL)
    else $error("row window table entry reused while a row still reads it");
  end

  a_q_align :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) q_valid == out_valid)
  else $error("inverse depth out of step with the texture path");
  a_fifo_space :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    out_valid |-> (fifo_ready && (int'(fifo_level) < REV_FIFO_DEPTH)))
  else $error("output FIFO overflow, credits lost");
  a_pix_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (o_pix_valid && !i_pix_ready) |=> (o_pix_valid && $stable(
      o_pix
  )))
  else $error("output pixel changed while stalled");
  a_hole_zero :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (o_pix_valid && !o_pix.valid) |-> ((o_pix.y == '0) && (o_pix.cb == '0) && (o_pix.cr == '0)
                                       && (o_pix.q == '0)))
  else $error("hole or outside pixel with non-zero fields");
  a_outside_hole :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (o_pix_valid && o_pix.outside) |-> !o_pix.valid)
  else $error("outside pixel marked valid");
  // Strip of each coded pixel, and the texture need against that strip.
  // Rows of a frame leave the evaluator before the frame retires, so the row
  // control still holds the frame's strips here.
  logic [STRIP_IDX_BITS-1:0] ev_index;
  logic [      DIM_BITS-1:0] ev_strip_last;
  logic [      ROW_BITS-1:0] need_rel;

  assign ev_index = STRIP_IDX_BITS'(ev_run - u_row.strip_base_r);
  assign ev_strip_last = (ev_index == u_row.strips_r - 1'b1) ? walk_height - 1'b1
                         : DIM_BITS'((int'(ev_index) + 1) << u_row.strip_log2_r) - 1'b1;
  assign need_rel = o_tex_need.lrow - walk_base;

  // The constants are read in the cycle after the evaluator output
  logic                      read_qc_r;
  logic [STRIP_RUN_BITS-1:0] read_run_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      read_qc_r <= 1'b0;
    end else begin
      read_qc_r <= ev_valid && (ev_code != '0);
    end
    read_run_r <= ev_run;
  end

  a_strip_slot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    read_qc_r |-> i_strip[read_run_r[STRIP_SLOT_BITS-1:0]].rev_valid[EYE]
                  && (i_strip[read_run_r[STRIP_SLOT_BITS-1:0]].run == read_run_r))
  else
    $error(
        "rev %0d: strip %0d not in its slot when a pixel reads its constants", INDEX, read_run_r
    );
  a_strip_tag :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (ev_valid && (ev_code != '0)) |-> win[ev_y[0]].tags[ev_tag.strip])
  else $error("rev %0d: code tag %0d names no strip of row %0d", INDEX, ev_tag.strip, ev_y);
  a_strip_need :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (ev_valid && (ev_code != '0)) |-> !need_rel[ROW_BITS-1]
                                      && (DIM_BITS'(need_rel) <= ev_strip_last))
  else
    $error(
        "rev %0d: texture need %0d passed strip %0d while a pixel reads it",
        INDEX,
        need_rel,
        ev_index
    );
  a_frame_row :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (ad_valid && ad_frame_last) |-> ad_row_last)
  else $error("frame ended inside a row");
`endif

endmodule
