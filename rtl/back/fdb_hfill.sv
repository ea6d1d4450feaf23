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
        need_r   <= (bank.job.out_height > DIM_BITS'(2)) ? 2'd3 : 2'd2;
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
      last_x_r  <= X_BITS'(bank.job.out_width - 1'b1);
      last_t_r  <= bank.job.out_height - 1'b1;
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

  logic    [     FILL_SLOTS-1:0][$bits(epix_t)-1:0] line_rdata;
  logic    [$bits(yabove_t)-1:0]                    yfill_rdata;
  logic    [$bits(cabove_t)-1:0]                    cfill_rdata;
  logic                                             yfill_wen;
  logic    [         X_BITS-1:0]                    yfill_waddr;
  yabove_t                                          yfill_wdata;
  logic                                             cfill_wen;
  logic    [         X_BITS-2:0]                    cfill_waddr;
  cabove_t                                          cfill_wdata;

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
      .WIDTH($bits(yabove_t)),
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
      .WIDTH($bits(cabove_t)),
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
  // Stage 1: neighbour reads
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
  logic                                          d1_valid_r;
  logic [     FILL_SLOTS-1:0][$bits(epix_t)-1:0] d1_line_r;
  logic [$bits(yabove_t)-1:0]                    d1_yfill_r;
  logic [$bits(cabove_t)-1:0]                    d1_cfill_r;
  logic [         X_BITS-1:0]                    d1_x_r;
  logic [ FILL_SLOT_BITS-1:0]                    d1_slot1_r;
  logic [ FILL_SLOT_BITS-1:0]                    d1_slot2_r;
  logic                                          d1_first_r;
  logic                                          d1_up_r;
  logic                                          d1_down1_r;
  logic                                          d1_down2_r;
  logic                                          d1_site_r;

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

  // The hole flag runs from the centre's valid and outside bits through both
  // run trackers to the fill class, so their select has a copy of its own. The
  // data fields share the other copies, to keep each under 64 loads.
  localparam int CENTRE_CLASS = 0;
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

  epix_t   centre;
  epix_t   down1;
  epix_t   down2;
  yabove_t up;
  cabove_t cup;

  assign centre.outside = d1_pix[d1_slot_r[CENTRE_CLASS]].outside;
  assign centre.valid   = d1_pix[d1_slot_r[CENTRE_CLASS]].valid;
  assign centre.y       = d1_pix[d1_slot_r[CENTRE_Y]].y;
  assign centre.cb      = d1_pix[d1_slot_r[CENTRE_CHROMA]].cb;
  assign centre.cr      = d1_pix[d1_slot_r[CENTRE_CHROMA]].cr;
  assign centre.q       = d1_pix[d1_slot_r[CENTRE_Q]].q;

  assign down1          = epix_t'(d1_line_r[d1_slot1_r]);
  assign down2          = epix_t'(d1_line_r[d1_slot2_r]);
  assign up             = yabove_t'(d1_yfill_r);
  assign cup            = cabove_t'(d1_cfill_r);

  // ==========================================================================
  // Run tracking and fill
  // ==========================================================================
  logic    [X_BITS-1:0] fill_x;
  logic                 fill_site;
  logic                 fill_outside;
  opix_t                result;
  qdepth_t              result_q;

  fdb_hfill_fill u_fill (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_valid    (d1_valid_r),
      .i_x        (d1_x_r),
      .i_first    (d1_first_r),
      .i_site     (d1_site_r),
      .i_up_row   (d1_up_r),
      .i_down1_row(d1_down1_r),
      .i_down2_row(d1_down2_r),
      .i_centre   (centre),
      .i_down1    (down1),
      .i_down2    (down2),
      .i_up       (up),
      .i_cup      (cup),
      .i_yrun     (yrun),
      .o_yrun_pop (yrun_pop),
      .i_crun     (crun),
      .o_crun_pop (crun_pop),
      .i_narrow   (narrow_r),
      .i_cnarrow  (cnarrow_r),
      .i_bg_thr   (bg_thr_r),
      .o_valid    (push),
      .o_x        (fill_x),
      .o_site     (fill_site),
      .o_outside  (fill_outside),
      .o_pix      (result),
      .o_q        (result_q)
  );

  // Filled rows
  assign yfill_wen           = push;
  assign yfill_waddr         = fill_x;
  assign yfill_wdata.outside = fill_outside;
  assign yfill_wdata.y       = result.y;
  assign yfill_wdata.q       = result_q;

  assign cfill_wen           = push && fill_site;
  assign cfill_waddr         = fill_x[X_BITS-1:1];
  assign cfill_wdata.outside = fill_outside;
  assign cfill_wdata.cb      = result.cb;
  assign cfill_wdata.cr      = result.cr;
  assign cfill_wdata.q       = result_q;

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
