// ============================================================================
// fdb_hfill.sv : hole filler of one eye
// ============================================================================

module fdb_hfill
  import fdb_pkg::*;
  import fdb_back_pkg::*;
(
    input  logic        i_clk,
    input  logic        i_rst_n,
    input  bank_t [1:0] i_bank,
    input  logic        i_valid,
    output logic        o_ready,
    input  epix_t       i_pix,
    output logic        o_valid,
    input  logic        i_ready,
    output opix_t       o_pix
);

  localparam int OUT_DEPTH = 16;
  localparam int LEVEL_BITS = $clog2(OUT_DEPTH + 1);
  localparam int YRUN_DEPTH = 2 * MAX_WIDTH;
  localparam int CRUN_DEPTH = MAX_WIDTH;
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
  // Row entry and run table
  // ==========================================================================
  logic  [FILL_SLOT_BITS-1:0] emit_slot_r;
  logic  [  FILL_SLOT_BITS:0] ahead_r;
  logic                       row_entered;
  logic  [    FILL_SLOTS-1:0] line_wen;
  logic  [        X_BITS-1:0] line_waddr;
  epix_t                      line_wdata;
  logic                       yrun_push;
  logic                       yrun_space;
  yrun_t                      yrun_in;
  logic                       crun_push;
  logic                       crun_space;
  crun_t                      crun_in;
  logic                       yrun_valid;
  logic                       yrun_pop;
  yrun_t                      yrun;
  logic                       crun_valid;
  logic                       crun_pop;
  crun_t                      crun;

  fdb_hfill_in u_in (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_bank      (i_bank),
      .i_valid     (i_valid),
      .o_ready     (o_ready),
      .i_pix       (i_pix),
      .i_slot_free (int'(ahead_r) < FILL_SLOTS),
      .o_row_done  (row_entered),
      .o_line_wen  (line_wen),
      .o_line_waddr(line_waddr),
      .o_line_wdata(line_wdata),
      .o_yrun_push (yrun_push),
      .i_yrun_space(yrun_space),
      .o_yrun      (yrun_in),
      .o_crun_push (crun_push),
      .i_crun_space(crun_space),
      .o_crun      (crun_in)
  );

  fdb_hfill_runq #(
      .WIDTH($bits(yrun_t)),
      .DEPTH(YRUN_DEPTH)
  ) u_yrun (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (yrun_push),
      .o_space(yrun_space),
      .i_data (yrun_in),
      .o_valid(yrun_valid),
      .i_pop  (yrun_pop),
      .o_data (yrun)
  );

  fdb_hfill_runq #(
      .WIDTH($bits(crun_t)),
      .DEPTH(CRUN_DEPTH)
  ) u_crun (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (crun_push),
      .o_space(crun_space),
      .i_data (crun_in),
      .o_valid(crun_valid),
      .i_pop  (crun_pop),
      .o_data (crun)
  );

  // ==========================================================================
  // Emission frame state
  // ==========================================================================
  // Row t is read once row min(H-1, t+2) has entered. ahead_r counts the
  // rows entered beyond the row being read, and need_r is the count that
  // row t requires, min(H-t, 3).
  logic    [  SEQ_BITS-1:0] frame_r;
  logic                     active_r;
  logic    [    X_BITS-1:0] last_x_r;
  logic    [  DIM_BITS-1:0] last_t_r;
  logic    [           2:0] narrow_r;
  logic    [           2:0] cnarrow_r;
  qdepth_t                  bg_thr_r;
  logic    [    X_BITS-1:0] x_r;
  logic    [    X_BITS-1:0] x_nxt;
  logic    [  DIM_BITS-1:0] t_r;
  logic    [           1:0] need_r;
  logic    [  DIM_BITS-1:0] rows_left;
  logic    [LEVEL_BITS-1:0] inflight_r;
  logic    [LEVEL_BITS-1:0] out_level;
  // Only a few fields of the bank are read here.
  /* verilator lint_off UNUSEDSIGNAL */
  bank_t                    bank;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                     start;
  logic                     rows_ready;
  logic                     credit_ok;
  logic                     issue;
  logic                     row_end;
  logic                     push;

  assign bank       = i_bank[frame_r[0]];
  assign start      = !active_r && (inflight_r == '0) && bank.valid && (bank.job.seq == frame_r);
  assign rows_ready = (ahead_r >= (FILL_SLOT_BITS + 1)'(need_r));
  assign rows_left  = last_t_r - t_r;
  assign credit_ok  = (int'(out_level) + int'(inflight_r)) < OUT_DEPTH;
  assign issue      = active_r && rows_ready && credit_ok;
  assign row_end    = (x_r == last_x_r);

  always_comb begin
    x_nxt = x_r;
    if (start || (issue && row_end)) begin
      x_nxt = '0;
    end else if (issue) begin
      x_nxt = x_r + 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      frame_r     <= '0;
      active_r    <= 1'b0;
      x_r         <= '0;
      t_r         <= '0;
      emit_slot_r <= '0;
      ahead_r     <= '0;
      need_r      <= '0;
      inflight_r  <= '0;
    end else begin
      inflight_r <= inflight_r + LEVEL_BITS'(issue) - LEVEL_BITS'(push);
      ahead_r    <= ahead_r + (FILL_SLOT_BITS + 1)'(row_entered)
                  - (FILL_SLOT_BITS + 1)'(issue && row_end);
      x_r <= x_nxt;
      if (start) begin
        active_r <= 1'b1;
        t_r      <= '0;
        need_r   <= (bank.job.height > DIM_BITS'(2)) ? 2'd3 : 2'd2;
      end else if (issue) begin
        if (row_end) begin
          t_r         <= t_r + 1'b1;
          emit_slot_r <= emit_slot_r + 1'b1;
          need_r      <= (rows_left > DIM_BITS'(3)) ? 2'd3 : 2'(rows_left);
          if (t_r == last_t_r) begin
            active_r <= 1'b0;
            frame_r  <= frame_r + 1'b1;
          end
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (start) begin
      last_x_r  <= X_BITS'(bank.job.width - 1'b1);
      last_t_r  <= bank.job.height - 1'b1;
      narrow_r  <= bank.job.narrow;
      cnarrow_r <= 3'((4'(bank.job.narrow) + 4'd1) >> 1);
      bg_thr_r  <= bank.job.bg_thr;
    end
  end

  // ==========================================================================
  // Line buffers and filled rows
  // ==========================================================================
  // Each buffer reads at its own kept copy of the column, because at the
  // layout build one register would drive the address pins of every macro.
  (* keep *) logic [FILL_SLOTS-1:0][X_BITS-1:0] line_raddr_r;
  (* keep *) logic [X_BITS-1:0] yfill_raddr_r;
  (* keep *) logic [X_BITS-2:0] cfill_raddr_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      line_raddr_r  <= '0;
      yfill_raddr_r <= '0;
      cfill_raddr_r <= '0;
    end else begin
      line_raddr_r  <= {FILL_SLOTS{x_nxt}};
      yfill_raddr_r <= x_nxt;
      cfill_raddr_r <= x_nxt[X_BITS-1:1];
    end
  end

  logic   [    FILL_SLOTS-1:0][$bits(epix_t)-1:0] line_rdata;
  logic   [$bits(yfill_t)-1:0]                    yfill_rdata;
  logic   [$bits(cfill_t)-1:0]                    cfill_rdata;
  logic                                           yfill_wen;
  logic   [        X_BITS-1:0]                    yfill_waddr;
  yfill_t                                         yfill_wdata;
  logic                                           cfill_wen;
  logic   [        X_BITS-2:0]                    cfill_waddr;
  cfill_t                                         cfill_wdata;

  for (genvar k = 0; k < FILL_SLOTS; k++) begin : g_line
    fdb_ram_1r1w #(
        .WIDTH($bits(epix_t)),
        .DEPTH(MAX_WIDTH)
    ) u_line (
        .i_clk  (i_clk),
        .i_wen  (line_wen[k]),
        .i_waddr(line_waddr),
        .i_wdata(line_wdata),
        .i_ren  (issue),
        .i_raddr(line_raddr_r[k]),
        .o_rdata(line_rdata[k])
    );
  end

  fdb_ram_1r1w #(
      .WIDTH($bits(yfill_t)),
      .DEPTH(MAX_WIDTH)
  ) u_yfill (
      .i_clk  (i_clk),
      .i_wen  (yfill_wen),
      .i_waddr(yfill_waddr),
      .i_wdata(yfill_wdata),
      .i_ren  (issue),
      .i_raddr(yfill_raddr_r),
      .o_rdata(yfill_rdata)
  );

  fdb_ram_1r1w #(
      .WIDTH($bits(cfill_t)),
      .DEPTH(MAX_WIDTH / 2)
  ) u_cfill (
      .i_clk  (i_clk),
      .i_wen  (cfill_wen),
      .i_waddr(cfill_waddr),
      .i_wdata(cfill_wdata),
      .i_ren  (issue),
      .i_raddr(cfill_raddr_r),
      .o_rdata(cfill_rdata)
  );

  // ==========================================================================
  // Stage 1: neighbours and run tracking
  // ==========================================================================
  logic                      e1_valid_r;
  logic [        X_BITS-1:0] e1_x_r;
  logic [FILL_SLOT_BITS-1:0] e1_slot_r;
  logic [FILL_SLOT_BITS-1:0] e1_slot1_r;
  logic [FILL_SLOT_BITS-1:0] e1_slot2_r;
  logic                      e1_first_r;
  logic                      e1_up_r;
  logic                      e1_down1_r;
  logic                      e1_down2_r;
  logic                      e1_site_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      e1_valid_r <= 1'b0;
    end else begin
      e1_valid_r <= issue;
    end
  end

  always_ff @(posedge i_clk) begin
    if (issue) begin
      e1_x_r     <= x_r;
      e1_slot_r  <= emit_slot_r;
      e1_slot1_r <= emit_slot_r + FILL_SLOT_BITS'(1);
      e1_slot2_r <= emit_slot_r + FILL_SLOT_BITS'(2);
      e1_first_r <= (x_r == '0);
      e1_up_r    <= (t_r != '0);
      e1_down1_r <= (t_r != last_t_r);
      e1_down2_r <= (t_r != last_t_r) && (t_r != last_t_r - 1'b1);
      e1_site_r  <= !t_r[0] && !x_r[0];
    end
  end

  // RAM read data are registered before any use, because a macro read
  // followed by the run check does not fit in one clock.
  logic                                         d1_valid_r;
  logic [    FILL_SLOTS-1:0][$bits(epix_t)-1:0] d1_line_r;
  logic [$bits(yfill_t)-1:0]                    d1_yfill_r;
  logic [$bits(cfill_t)-1:0]                    d1_cfill_r;
  logic [        X_BITS-1:0]                    d1_x_r;
  logic [FILL_SLOT_BITS-1:0]                    d1_slot1_r;
  logic [FILL_SLOT_BITS-1:0]                    d1_slot2_r;
  logic                                         d1_first_r;
  logic                                         d1_up_r;
  logic                                         d1_down1_r;
  logic                                         d1_down2_r;
  logic                                         d1_site_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      d1_valid_r <= 1'b0;
    end else begin
      d1_valid_r <= e1_valid_r;
    end
  end

  // No enable, so that the valid bit does not fan out to every data bit
  always_ff @(posedge i_clk) begin
    d1_line_r  <= line_rdata;
    d1_yfill_r <= yfill_rdata;
    d1_cfill_r <= cfill_rdata;
    d1_x_r     <= e1_x_r;
    d1_slot1_r <= e1_slot1_r;
    d1_slot2_r <= e1_slot2_r;
    d1_first_r <= e1_first_r;
    d1_up_r    <= e1_up_r;
    d1_down1_r <= e1_down1_r;
    d1_down2_r <= e1_down2_r;
    d1_site_r  <= e1_site_r;
  end

  // The hole flag runs from the centre's valid bit through both run
  // trackers to the fill class, so its select has a copy of its own. The
  // data fields share the other copies, to keep each under 64 loads.
  localparam int CENTRE_VALID = 0;
  localparam int CENTRE_Y = 1;
  localparam int CENTRE_CHROMA = 2;
  localparam int CENTRE_Q = 3;
  localparam int CENTRE_COPIES = 4;

  (* keep *) logic [CENTRE_COPIES-1:0][FILL_SLOT_BITS-1:0] d1_slot_r;
  epix_t [FILL_SLOTS-1:0] d1_pix;

  always_ff @(posedge i_clk) begin
    d1_slot_r <= {CENTRE_COPIES{e1_slot_r}};
  end

  assign d1_pix = d1_line_r;

  epix_t  centre;
  // Chroma of the row below the centre is never a candidate.
  /* verilator lint_off UNUSEDSIGNAL */
  epix_t  down1;
  /* verilator lint_on UNUSEDSIGNAL */
  epix_t  down2;
  yfill_t up;
  cfill_t cup;

  assign centre.valid = d1_pix[d1_slot_r[CENTRE_VALID]].valid;
  assign centre.y     = d1_pix[d1_slot_r[CENTRE_Y]].y;
  assign centre.cb    = d1_pix[d1_slot_r[CENTRE_CHROMA]].cb;
  assign centre.cr    = d1_pix[d1_slot_r[CENTRE_CHROMA]].cr;
  assign centre.q     = d1_pix[d1_slot_r[CENTRE_Q]].q;

  assign down1        = epix_t'(d1_line_r[d1_slot1_r]);
  assign down2        = epix_t'(d1_line_r[d1_slot2_r]);
  assign up           = yfill_t'(d1_yfill_r);
  assign cup          = cfill_t'(d1_cfill_r);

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

  assign hole = !centre.valid;

  fdb_hfill_track #(
      .LEN_BITS (X_BITS + 1),
      .DATA_BITS($bits(yfill_t))
  ) u_track_y (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_step         (d1_valid_r),
      .i_first        (d1_first_r),
      .i_hole         (hole),
      .i_data         ({centre.y, centre.q}),
      .i_rec_has_right(yrun.has_right),
      .i_rec_len      (yrun.len),
      .i_rec_data     ({yrun.y, yrun.q}),
      .o_pop          (yrun_pop),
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

  assign site = d1_valid_r && d1_site_r;

  fdb_hfill_track #(
      .LEN_BITS (X_BITS),
      .DATA_BITS($bits(cfill_t))
  ) u_track_c (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_step         (site),
      .i_first        (d1_first_r),
      .i_hole         (hole),
      .i_data         ({centre.cb, centre.cr, centre.q}),
      .i_rec_has_right(crun.has_right),
      .i_rec_len      (crun.len),
      .i_rec_data     ({crun.cb, crun.cr, crun.q}),
      .o_pop          (crun_pop),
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
      e2_valid_r <= d1_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    logic   down1_ok;
    logic   down2_ok;
    yfill_t below;

    down1_ok = d1_down1_r && down1.valid;
    down2_ok = d1_down2_r && down2.valid;
    below.y  = down1_ok ? down1.y : down2.y;
    below.q  = down1_ok ? down1.q : down2.q;

    e2_x_r <= d1_x_r;
    e2_site_r <= d1_site_r;
    e2_centre_r <= centre;
    e2_up_r <= d1_up_r;
    e2_above_r <= up;
    e2_cabove_cb_r <= cup.cb;
    e2_cabove_cr_r <= cup.cr;

    // Luma
    e2_narrow_r <= has_left && has_right && (len <= LIM_BITS'(narrow_r));
    e2_wide_r <= wide_class(has_left, has_right);
    e2_left_r <= left_now;
    e2_right_r <= right;

    e2_present_r <= {down1_ok || down2_ok, d1_up_r, 1'b1, 1'b1};
    e2_dist_r[0] <= FILL_DIST_BITS'(dist_left);
    e2_dist_r[1] <= FILL_DIST_BITS'(dist_right);
    e2_dist_r[2] <= FILL_DIST_BITS'(1);
    e2_dist_r[3] <= down1_ok ? FILL_DIST_BITS'(1) : FILL_DIST_BITS'(2);
    // Absent candidates are zeroed so that no unknown RAM word reaches the
    // weighted sums, where a zero weight would not mask it in simulation.
    e2_q_r[0] <= left_now.q;
    e2_q_r[1] <= right.q;
    e2_q_r[2] <= d1_up_r ? up.q : '0;
    e2_q_r[3] <= (down1_ok || down2_ok) ? below.q : '0;
    e2_val_r[0] <= left_now.y;
    e2_val_r[1] <= right.y;
    e2_val_r[2] <= d1_up_r ? up.y : '0;
    e2_val_r[3] <= (down1_ok || down2_ok) ? below.y : '0;

    // Chroma
    e2_cnarrow_r <= chas_left && chas_right && (clen <= X_BITS'(cnarrow_r));
    e2_cwide_r <= wide_class(chas_left, chas_right);
    e2_cleft_r <= cleft_now;
    e2_cright_r <= cright;
    e2_cpresent_r <= {down2_ok, d1_up_r, 1'b1, 1'b1};
    e2_cdist_r <= {
      FILL_DIST_BITS'(1),
      FILL_DIST_BITS'(1),
      FILL_DIST_BITS'(cdist_right),
      FILL_DIST_BITS'(cdist_left)
    };
    e2_cq_r[0] <= cleft_now.q;
    e2_cq_r[1] <= cright.q;
    e2_cq_r[2] <= d1_up_r ? cup.q : '0;
    e2_cq_r[3] <= down2_ok ? down2.q : '0;
    e2_cval_r[0] <= {cleft_now.cr, cleft_now.cb};
    e2_cval_r[1] <= {cright.cr, cright.cb};
    e2_cval_r[2] <= d1_up_r ? {cup.cr, cup.cb} : '0;
    e2_cval_r[3] <= down2_ok ? {down2.cr, down2.cb} : '0;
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
      .i_bg_thr (bg_thr_r),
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
      .i_bg_thr (bg_thr_r),
      .o_val    (interp_c),
      .o_qmin   (interp_cq)
  );

  // ==========================================================================
  // Stage 3: pass-through and wide fill
  // ==========================================================================
  typedef struct packed {
    logic [X_BITS-1:0] x;
    logic              site;
    logic              use_interp;
    logic              use_cinterp;
    pix_t              y;
    qdepth_t           q;
    pix_t              cb;
    pix_t              cr;
  } direct_t;

  direct_t    direct;
  direct_t    delay_r[DELAY];
  logic [DELAY-1:0] delay_valid_r;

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
    direct.use_interp  = !e2_centre_r.valid && e2_narrow_r;
    direct.use_cinterp = !e2_centre_r.valid && e2_cnarrow_r;
    if (e2_centre_r.valid) begin
      direct.y  = e2_centre_r.y;
      direct.q  = e2_centre_r.q;
      direct.cb = e2_centre_r.cb;
      direct.cr = e2_centre_r.cr;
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
  // Final selection and filled rows
  // ==========================================================================
  direct_t last;
  opix_t   result;
  qdepth_t result_q;

  assign last = delay_r[DELAY-1];
  assign push = delay_valid_r[DELAY-1];

  always_comb begin
    result   = '0;
    result.y = last.use_interp ? interp_y[0] : last.y;
    result_q = last.use_interp ? interp_q : last.q;
    if (last.site) begin
      result.cb = last.use_cinterp ? interp_c[0] : last.cb;
      result.cr = last.use_cinterp ? interp_c[1] : last.cr;
    end
  end

  assign yfill_wen      = push;
  assign yfill_waddr    = last.x;
  assign yfill_wdata.y  = result.y;
  assign yfill_wdata.q  = result_q;

  assign cfill_wen      = push && last.site;
  assign cfill_waddr    = last.x[X_BITS-1:1];
  assign cfill_wdata.cb = result.cb;
  assign cfill_wdata.cr = result.cr;
  assign cfill_wdata.q  = result_q;

  // ==========================================================================
  // Output queue
  // ==========================================================================
  logic out_ready;

  fdb_fifo #(
      .WIDTH($bits(opix_t)),
      .DEPTH(OUT_DEPTH)
  ) u_out (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(push),
      .o_ready(out_ready),
      .i_data (result),
      .o_valid(o_valid),
      .i_ready(i_ready),
      .o_data (o_pix),
      .o_level(out_level)
  );

  // ==========================================================================
  // Assertions
  // ==========================================================================
`ifndef SYNTHESIS
  a_out_space :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) push |-> out_ready)
  else $error("filled pixel with no output space");
  a_run_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) yrun_pop |-> yrun_valid)
  else $error("luma run record missing");
  a_crun_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) crun_pop |-> crun_valid)
  else $error("chroma run record missing");
  a_narrow_dist :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (e2_valid_r && !e2_centre_r.valid && e2_narrow_r)
    |-> (e2_dist_r[0] inside {[1:4]}) && (e2_dist_r[1] inside {[1:4]}))
  else $error("narrow fill distance out of range");
  a_raddr_copies :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    line_raddr_r == {FILL_SLOTS{x_r}} && yfill_raddr_r == x_r && cfill_raddr_r == x_r[X_BITS-1:1])
  else $error("line buffer address copies differ from the column");
  a_centre_copies :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    d1_valid_r |-> d1_slot_r == {CENTRE_COPIES{d1_slot_r[0]}})
  else $error("centre select copies differ");
  a_rows_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) int'(ahead_r) <= FILL_SLOTS)
  else $error("row entered over a row still in use");
`endif

endmodule
