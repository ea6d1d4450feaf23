// ============================================================================
// fdb_hfill_in.sv : hole filler row entry and run recording
// ============================================================================

module fdb_hfill_in
  import fdb_pkg::*;
  import fdb_back_pkg::*;
(
    input  logic                   i_clk,
    input  logic                   i_rst_n,
    input  bank_t [           1:0] i_bank,
    input  logic                   i_valid,
    output logic                   o_ready,
    input  epix_t                  i_pix,
    input  logic                   i_slot_free,
    output logic                   o_row_done,
    output logic  [FILL_SLOTS-1:0] o_line_wen,
    output logic  [    X_BITS-1:0] o_line_waddr,
    output epix_t                  o_line_wdata,
    output logic                   o_yrun_push,
    input  logic                   i_yrun_space,
    output yrun_t                  o_yrun,
    output logic                   o_crun_push,
    input  logic                   i_crun_space,
    output crun_t                  o_crun
);

  // ==========================================================================
  // Frame state
  // ==========================================================================
  logic  [      SEQ_BITS-1:0] frame_r;
  logic                       active_r;
  logic  [        X_BITS-1:0] last_x_r;
  logic  [      DIM_BITS-1:0] last_t_r;
  logic  [        X_BITS-1:0] x_r;
  logic  [      DIM_BITS-1:0] t_r;
  logic  [FILL_SLOT_BITS-1:0] slot_r;
  // Only the frame size is read here.
  /* verilator lint_off UNUSEDSIGNAL */
  bank_t                      bank;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                       start;
  logic                       fire;
  logic                       row_end;

  assign bank       = i_bank[frame_r[0]];
  assign start      = !active_r && bank.valid && (bank.job.seq == frame_r);
  assign row_end    = (x_r == last_x_r);
  assign o_ready    = active_r && i_slot_free && i_yrun_space && i_crun_space;
  assign fire       = i_valid && o_ready;
  assign o_row_done = fire && row_end;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      frame_r  <= '0;
      active_r <= 1'b0;
      x_r      <= '0;
      t_r      <= '0;
      slot_r   <= '0;
    end else begin
      if (start) begin
        active_r <= 1'b1;
        x_r      <= '0;
        t_r      <= '0;
      end else if (fire) begin
        if (row_end) begin
          x_r    <= '0;
          t_r    <= t_r + 1'b1;
          slot_r <= slot_r + 1'b1;
          if (t_r == last_t_r) begin
            active_r <= 1'b0;
            frame_r  <= frame_r + 1'b1;
          end
        end else begin
          x_r <= x_r + 1'b1;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (start) begin
      last_x_r <= X_BITS'(bank.job.out_width - 1'b1);
      last_t_r <= bank.job.out_height - 1'b1;
    end
  end

  // ==========================================================================
  // Line buffer write
  // ==========================================================================
  always_comb begin
    o_line_wen = '0;
    o_line_wen[slot_r] = fire;
  end

  assign o_line_waddr = x_r;
  assign o_line_wdata = i_pix;

  // ==========================================================================
  // Luma runs
  // ==========================================================================
  // A record is written when its run ends, at the valid or outside pixel
  // that closes it or at the row end, so it carries the right border. An
  // outside pixel closes a run as the row end does, with no border.
  logic            hole;
  logic            run_r;
  logic [X_BITS:0] len_r;
  logic [X_BITS:0] len_cur;

  assign hole    = !i_pix.valid && !i_pix.outside;
  assign len_cur = run_r ? len_r + 1'b1 : (X_BITS + 1)'(1);

  always_comb begin
    o_yrun_push      = fire && (hole ? row_end : run_r);
    o_yrun           = '0;
    o_yrun.has_right = i_pix.valid;
    o_yrun.len       = hole ? len_cur : len_r;
    o_yrun.y         = i_pix.y;
    o_yrun.q         = i_pix.q;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      run_r <= 1'b0;
      len_r <= '0;
    end else if (fire) begin
      run_r <= hole && !row_end;
      if (hole) begin
        len_r <= len_cur;
      end
    end
  end

  // ==========================================================================
  // Chroma runs
  // ==========================================================================
  logic              site;
  logic              site_last;
  logic              crun_r;
  logic [X_BITS-1:0] clen_r;
  logic [X_BITS-1:0] clen_cur;

  assign site      = !t_r[0] && !x_r[0];
  assign site_last = (x_r == last_x_r - 1'b1);
  assign clen_cur  = crun_r ? clen_r + 1'b1 : X_BITS'(1);

  always_comb begin
    o_crun_push      = fire && site && (hole ? site_last : crun_r);
    o_crun           = '0;
    o_crun.has_right = i_pix.valid;
    o_crun.len       = hole ? clen_cur : clen_r;
    o_crun.cb        = i_pix.cb;
    o_crun.cr        = i_pix.cr;
    o_crun.q         = i_pix.q;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      crun_r <= 1'b0;
      clen_r <= '0;
    end else if (fire && site) begin
      crun_r <= hole && !site_last;
      if (hole) begin
        clen_r <= clen_cur;
      end
    end
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================
`ifndef SYNTHESIS
  a_in_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (i_valid && !o_ready) |=> i_valid)
  else $error("pixel valid dropped before the transfer");
  a_in_payload :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (i_valid && !o_ready) |=> $stable(i_pix))
  else $error("pixel changed while stalled");
  a_no_ready_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !active_r |-> !o_ready)
  else $error("pixel accepted outside a frame");
  a_hole_fields :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (fire && hole) |-> (i_pix == '0))
  else $error("hole with nonzero fields");
  a_outside_fields :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (fire && i_pix.outside) |-> (i_pix == epix_t
'{outside: 1'b1, default: '0}
  ))
  else $error("outside pixel with other fields set");
`endif

endmodule
