// ============================================================================
// fdb_rev_rel.sv : held rows, slot pointer and releases
// ============================================================================

module fdb_rev_rel
  import fdb_pkg::*;
  import fdb_rev_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input logic                i_start,
    input logic [DIM_BITS-1:0] i_height,
    input logic [DIM_BITS-1:0] i_out_height,

    input  logic                i_push,
    input  logic [DIM_BITS-1:0] i_push_row,
    input  logic [  Y_BITS-1:0] i_push_lo,
    output logic                o_push_ready,
    output logic [  Y_BITS-1:0] o_rel_prev,

    input logic i_ptr_end,
    input logic i_row_done,

    output logic [      DIM_BITS-1:0] o_ptr,
    output logic [    ZSLOT_BITS-1:0] o_zslot,
    output logic [ TEX_SLOT_BITS-1:0] o_lslot,
    output logic [TEX_CSLOT_BITS-1:0] o_cslot,
    output logic [      ROW_BITS-1:0] o_base,
    output logic [     CROW_BITS-1:0] o_cbase,
    output logic                      o_retired,

    output logic      [ROW_BITS-1:0] o_zr_release,
    output tex_need_t                o_tex_need
);

  localparam int QUEUE = 2;
  localparam int REL_BITS = DIM_BITS + 1;

  typedef logic signed [REL_BITS-1:0] rel_t;

  // ==========================================================================
  // Frame state
  // ==========================================================================
  logic                running_r;
  logic                ended_r;
  logic [DIM_BITS-1:0] height_r;
  logic [DIM_BITS-1:0] out_height_r;
  logic [DIM_BITS-1:0] done_rows_r;
  logic                retire;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      height_r     <= '0;
      out_height_r <= '0;
    end else if (i_start) begin
      height_r     <= i_height;
      out_height_r <= i_out_height;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      done_rows_r <= '0;
    end else if (i_start) begin
      done_rows_r <= '0;
    end else if (i_row_done) begin
      done_rows_r <= done_rows_r + 1'b1;
    end
  end

  // ==========================================================================
  // Slot pointer
  // ==========================================================================
  // The pointer follows the newest held row lo one row a clock, so every
  // ring slot is kept by increment and wrap. After the frame's last row has
  // been taken it runs on to the frame's height, the next frame's row 0.
  logic [      DIM_BITS-1:0] ptr_r;
  logic [      DIM_BITS-1:0] ptgt_r;
  logic [    ZSLOT_BITS-1:0] zslot_r;
  logic [ TEX_SLOT_BITS-1:0] lslot_r;
  logic [TEX_CSLOT_BITS-1:0] cslot_r;
  logic                      step;

  assign step = (ptr_r != ptgt_r);

  function automatic logic [ZSLOT_BITS-1:0] next_zslot(input logic [ZSLOT_BITS-1:0] slot);
    return (int'(slot) == ZROWS - 1) ? '0 : slot + 1'b1;
  endfunction

  function automatic logic [TEX_SLOT_BITS-1:0] next_lslot(input logic [TEX_SLOT_BITS-1:0] slot);
    return (int'(slot) == TEX_ROWS - 1) ? '0 : slot + 1'b1;
  endfunction

  function automatic logic [TEX_CSLOT_BITS-1:0] next_cslot(input logic [TEX_CSLOT_BITS-1:0] slot);
    return (int'(slot) == TEX_CROWS - 1) ? '0 : slot + 1'b1;
  endfunction

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ptr_r   <= '0;
      ptgt_r  <= '0;
      zslot_r <= '0;
      lslot_r <= '0;
      cslot_r <= '0;
    end else begin
      if (retire) begin
        ptr_r  <= '0;
        ptgt_r <= '0;
      end else begin
        if (step) begin
          ptr_r <= ptr_r + 1'b1;
        end
        if (i_push) begin
          ptgt_r <= DIM_BITS'(i_push_lo);
        end else if (i_ptr_end) begin
          ptgt_r <= height_r;
        end
      end
      if (step) begin
        zslot_r <= next_zslot(zslot_r);
        lslot_r <= next_lslot(lslot_r);
        if (ptr_r[0]) begin
          cslot_r <= next_cslot(cslot_r);
        end
      end
    end
  end

  assign o_ptr      = ptr_r;
  assign o_zslot    = zslot_r;
  assign o_lslot    = lslot_r;
  assign o_cslot    = cslot_r;
  assign o_rel_prev = Y_BITS'(ptgt_r);

  // ==========================================================================
  // Release queue
  // ==========================================================================
  // A lit row's release waits until every read of the rows before it has
  // issued. Headers run at most one row ahead of the walk, so two entries
  // cover the row being walked and the next.
  logic [QUEUE-1:0]               qvalid_r;
  logic [QUEUE-1:0][DIM_BITS-1:0] qrow_r;
  logic [QUEUE-1:0][  Y_BITS-1:0] qlo_r;
  logic                           apply;

  assign apply        = qvalid_r[0] && (done_rows_r >= qrow_r[0]);
  assign o_push_ready = !qvalid_r[QUEUE-1];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      qvalid_r <= '0;
    end else begin
      if (apply) begin
        qvalid_r[0] <= qvalid_r[1] || (i_push && qvalid_r[0]);
        qrow_r[0]   <= qvalid_r[1] ? qrow_r[1] : i_push_row;
        qlo_r[0]    <= qvalid_r[1] ? qlo_r[1] : i_push_lo;
        qvalid_r[1] <= i_push && qvalid_r[1];
        qrow_r[1]   <= i_push_row;
        qlo_r[1]    <= i_push_lo;
      end else if (i_push) begin
        if (!qvalid_r[0]) begin
          qvalid_r[0] <= 1'b1;
          qrow_r[0]   <= i_push_row;
          qlo_r[0]    <= i_push_lo;
        end else begin
          qvalid_r[1] <= 1'b1;
          qrow_r[1]   <= i_push_row;
          qlo_r[1]    <= i_push_lo;
        end
      end
    end
  end

  // ==========================================================================
  // Release values, relative to the frame
  // ==========================================================================
  // Luma need lo - BAND - 1 and CbCr need floor((lo - BAND - 1) / 2), both
  // at least 0. At the frame's end every row of the frame is released.
  logic [DIM_BITS-1:0] zrel_r;
  logic [DIM_BITS-1:0] lrel_r;
  logic [DIM_BITS-1:0] crel_r;
  rel_t                reach;
  logic                frame_done;

  assign reach      = rel_t'(qlo_r[0]) - rel_t'(BAND + 1);
  assign frame_done = running_r && !ended_r && !qvalid_r[0] && (done_rows_r == out_height_r);
  assign retire     = ended_r && (ptr_r == height_r) && (ptgt_r == height_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      running_r <= 1'b0;
      ended_r   <= 1'b0;
      zrel_r    <= '0;
      lrel_r    <= '0;
      crel_r    <= '0;
    end else begin
      if (i_start) begin
        running_r <= 1'b1;
      end
      if (apply) begin
        zrel_r <= DIM_BITS'(qlo_r[0]);
        lrel_r <= reach[REL_BITS-1] ? '0 : DIM_BITS'(reach);
        crel_r <= reach[REL_BITS-1] ? '0 : DIM_BITS'(reach >>> 1);
      end else if (frame_done) begin
        ended_r <= 1'b1;
        zrel_r  <= height_r;
        lrel_r  <= height_r;
        crel_r  <= height_r >> 1;
      end else if (retire) begin
        running_r <= 1'b0;
        ended_r   <= 1'b0;
        zrel_r    <= '0;
        lrel_r    <= '0;
        crel_r    <= '0;
      end
    end
  end

  // ==========================================================================
  // Frame bases and release outputs
  // ==========================================================================
  // The bases step by the frame's height in the same cycle as the relative
  // values return to zero, so the outputs hold their value across the step.
  logic [ ROW_BITS-1:0] base_r;
  logic [CROW_BITS-1:0] cbase_r;
  logic [ ROW_BITS-1:0] base_next_r;
  logic [CROW_BITS-1:0] cbase_next_r;
  logic [ ROW_BITS-1:0] zrelease_r;
  logic [ ROW_BITS-1:0] lneed_r;
  logic [CROW_BITS-1:0] cneed_r;

  always_ff @(posedge i_clk) begin
    base_next_r  <= base_r + ROW_BITS'(height_r);
    cbase_next_r <= cbase_r + CROW_BITS'(height_r >> 1);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      base_r     <= '0;
      cbase_r    <= '0;
      zrelease_r <= '0;
      lneed_r    <= '0;
      cneed_r    <= '0;
    end else begin
      if (retire) begin
        base_r  <= base_next_r;
        cbase_r <= cbase_next_r;
      end
      zrelease_r <= base_r + ROW_BITS'(zrel_r);
      lneed_r    <= base_r + ROW_BITS'(lrel_r);
      cneed_r    <= cbase_r + CROW_BITS'(crel_r);
    end
  end

  assign o_base       = base_r;
  assign o_cbase      = cbase_r;
  assign o_retired    = retire;
  assign o_zr_release = zrelease_r;
  assign o_tex_need   = '{lrow: lneed_r, crow: cneed_r};

  // ==========================================================================
  // Assertions
  // ==========================================================================
`ifndef SYNTHESIS
  a_push_space :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_push |-> (o_push_ready || apply))
  else $error("release queue overflow");
  a_push_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_push |-> (DIM_BITS'(i_push_lo) >= ptgt_r) && (DIM_BITS'(i_push_lo) < height_r))
  else $error("held row moved backward or past the frame");
  a_ptr_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (ptr_r <= ptgt_r) && (ptgt_r <= height_r))
  else $error("slot pointer out of range");
  a_rel_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (zrel_r <= height_r) && (lrel_r <= height_r) && (crel_r <= (height_r >> 1)))
  else $error("release past the frame's last row");
  a_rel_ahead :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !ended_r |-> (zrel_r <= ptgt_r))
  else $error("ring release ahead of the held rows");
  a_zrel_mono :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $past(
      i_rst_n
  ) |-> ($signed(
      o_zr_release - $past(o_zr_release)
  ) >= 0))
  else $error("ring release moved backward");
  a_lneed_mono :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $past(
      i_rst_n
  ) |-> ($signed(
      o_tex_need.lrow - $past(o_tex_need.lrow)
  ) >= 0))
  else $error("luma need moved backward");
  a_cneed_mono :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $past(
      i_rst_n
  ) |-> ($signed(
      o_tex_need.crow - $past(o_tex_need.crow)
  ) >= 0))
  else $error("CbCr need moved backward");
  a_done_rows :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_row_done |-> (running_r && (done_rows_r < out_height_r)))
  else $error("row reads finished outside a frame");
  a_need_end :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    ended_r |-> (lrel_r == height_r) && (zrel_r == height_r))
  else $error("finished frame still holds rows");
  a_base_ahead :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    retire |-> (base_next_r == base_r + ROW_BITS'(height_r))
               && (cbase_next_r == cbase_r + CROW_BITS'(height_r >> 1)))
  else $error("next frame bases not ready at the frame end");

  // Frames have an even height, so a CbCr base and need are the luma ones
  // halved, modulo their own width.
  a_cbase_half :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) cbase_r == base_r[CROW_BITS:1])
  else $error("CbCr base %0d is not half the luma base %0d", cbase_r, base_r);
  a_cneed_half :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) cneed_r == lneed_r[CROW_BITS:1])
  else $error("CbCr need %0d is not half the luma need %0d", cneed_r, lneed_r);
`endif

endmodule
