// ============================================================================
// fdb_rev_rel_fv.sv : reverse warper releases against the frame's rows
// ============================================================================

module fdb_rev_rel_fv
  import fdb_pkg::*;
  import fdb_rev_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input logic                i_start,
    input logic [DIM_BITS-1:0] i_height,
    input logic [DIM_BITS-1:0] i_out_height,

    // Header of the next output row, lit or not, with its lo_eff
    input logic              i_header,
    input logic              i_lit,
    input logic [Y_BITS-1:0] i_lo,

    input logic i_ptr_end,
    input logic i_row_done,

    // Watched output row, taken in reset
    input logic [DIM_BITS-1:0] i_row
);

  typedef logic [ROW_BITS-1:0] row_t;
  typedef logic [CROW_BITS-1:0] crow_t;
  typedef logic [DIM_BITS-1:0] dim_t;

  // Luma release for a ring release lo, max(0, lo - BAND - 1)
  function automatic dim_t luma_need(input dim_t lo);
    return (lo > dim_t'(BAND + 1)) ? lo - dim_t'(BAND + 1) : '0;
  endfunction

  // ==========================================================================
  // Design under test
  // ==========================================================================
  logic                           push;
  logic                           push_ready;
  logic      [        Y_BITS-1:0] rel_prev;
  dim_t                           ptr;
  logic      [    ZSLOT_BITS-1:0] zslot;
  logic      [ TEX_SLOT_BITS-1:0] lslot;
  logic      [TEX_CSLOT_BITS-1:0] cslot;
  row_t                           base;
  crow_t                          cbase;
  logic                           retired;
  row_t                           release_row;
  tex_need_t                      need;
  dim_t                           headers_r;

  assign push = i_header && i_lit;

  fdb_rev_rel u_dut (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_start     (i_start),
      .i_height    (i_height),
      .i_out_height(i_out_height),
      .i_push      (push),
      .i_push_row  (headers_r),
      .i_push_lo   (i_lo),
      .o_push_ready(push_ready),
      .o_rel_prev  (rel_prev),
      .i_ptr_end   (i_ptr_end),
      .i_row_done  (i_row_done),
      .o_ptr       (ptr),
      .o_zslot     (zslot),
      .o_lslot     (lslot),
      .o_cslot     (cslot),
      .o_base      (base),
      .o_cbase     (cbase),
      .o_retired   (retired),
      .o_zr_release(release_row),
      .o_tex_need  (need)
  );

  // ==========================================================================
  // Frame model
  // ==========================================================================
  // Running row of the frame's row 0 in the ring and the luma and CbCr
  // bands, headers taken and output rows whose reads have all issued.
  logic  running_r;
  logic  ptr_ended_r;
  dim_t  height_r;
  dim_t  out_height_r;
  dim_t  done_r;
  row_t  base_r;
  crow_t cbase_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      running_r    <= 1'b0;
      ptr_ended_r  <= 1'b0;
      height_r     <= '0;
      out_height_r <= '0;
      headers_r    <= '0;
      done_r       <= '0;
      base_r       <= '0;
      cbase_r      <= '0;
    end else begin
      if (i_start) begin
        running_r    <= 1'b1;
        ptr_ended_r  <= 1'b0;
        height_r     <= i_height;
        out_height_r <= i_out_height;
        headers_r    <= '0;
        done_r       <= '0;
      end else if (retired) begin
        running_r   <= 1'b0;
        ptr_ended_r <= 1'b0;
        base_r    <= base_r + row_t'(height_r);
        cbase_r   <= cbase_r + crow_t'(height_r >> 1);
      end else begin
        if (i_header) begin
          headers_r <= headers_r + 1'b1;
        end
        if (i_row_done) begin
          done_r <= done_r + 1'b1;
        end
        if (i_ptr_end) begin
          ptr_ended_r <= 1'b1;
        end
      end
    end
  end

  // ==========================================================================
  // Watched row
  // ==========================================================================
  // lo_eff of the watched output row once its lit header is taken in the
  // frame, and the releases that row allows while its reads issue.
  dim_t watch_r;
  logic tagged_r;
  dim_t tag_lo_r;
  row_t tag_luma;
  logic reading;

  assign tag_luma = base_r + row_t'(luma_need(tag_lo_r));
  assign reading  = running_r && tagged_r && done_r == watch_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      watch_r  <= i_row;
      tagged_r <= 1'b0;
    end else if (i_start) begin
      tagged_r <= 1'b0;
    end else if (push && headers_r == watch_r) begin
      tagged_r <= 1'b1;
      tag_lo_r <= dim_t'(i_lo);
    end
  end

  // ==========================================================================
  // Release checks
  // ==========================================================================
  row_t  release_r;
  row_t  luma_r;
  crow_t chroma_r;
  logic  ran_r;
  row_t  zfrom;
  row_t  lfrom;
  crow_t cfrom;
  row_t  zback;
  row_t  lback;
  crow_t cback;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ran_r <= 1'b0;
    end else begin
      ran_r <= 1'b1;
    end
    release_r <= release_row;
    luma_r    <= need.lrow;
    chroma_r  <= need.crow;
  end

  // Releases relative to the frame's first row, and steps since the cycle before
  assign zfrom = release_row - base_r;
  assign lfrom = need.lrow - base_r;
  assign cfrom = need.crow - cbase_r;
  assign zback = release_row - release_r;
  assign lback = need.lrow - luma_r;
  assign cback = need.crow - chroma_r;

  logic in_frame;
  logic idle_held;
  logic end_all;
  logic moved_forward;
  logic watched_held;
  logic chroma_half;

  assign in_frame = zfrom <= row_t'(height_r) && lfrom <= row_t'(height_r) && cfrom <= crow_t'(height_r >> 1);
  assign idle_held = running_r || (zfrom == '0 && lfrom == '0 && cfrom == '0);
  assign end_all = !retired || done_r == out_height_r;
  assign moved_forward = !ran_r || (!zback[ROW_BITS-1] && !lback[ROW_BITS-1] && !cback[CROW_BITS-1]);
  assign chroma_half = need.crow == need.lrow[CROW_BITS:1];
  assign watched_held  = !reading || ((release_row - base_r) <= row_t'(tag_lo_r)
                                      && (need.lrow - base_r) <= (tag_luma - base_r));

  // ==========================================================================
  // Properties
  // ==========================================================================
`ifdef FORMAL
  fdb_fv_start u_start (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n)
  );

  // Release outputs, one register after the bases and relative values
  row_t  zsum_r;
  row_t  lsum_r;
  crow_t csum_r;

  always_ff @(posedge i_clk) begin
    zsum_r <= i_rst_n ? u_dut.base_r + row_t'(u_dut.zrel_r) : '0;
    lsum_r <= i_rst_n ? u_dut.base_r + row_t'(u_dut.lrel_r) : '0;
    csum_r <= i_rst_n ? u_dut.cbase_r + crow_t'(u_dut.crel_r) : '0;
  end

  // Row unit: a frame starts only once the previous one has retired, with an
  // even height of at most MAX_HEIGHT and at least one output row
  always_comb begin
    if (i_rst_n && i_start) begin
      assume (!running_r && !i_header && !i_row_done && !i_ptr_end);
      assume (i_height != '0 && !i_height[0] && int'(i_height) <= MAX_HEIGHT);
      assume (i_out_height != '0 && int'(i_out_height) <= MAX_HEIGHT);
    end
  end

  // Headers in row order, at most one per output row, the lit ones pushed
  // with room in the queue and lo_eff in rel_prev to H - 1
  always_comb begin
    if (i_rst_n && i_header) begin
      assume (running_r && headers_r < out_height_r);
    end
    if (i_rst_n && push) begin
      assume (push_ready || u_dut.apply);
      assume (i_lo >= rel_prev && dim_t'(i_lo) < height_r);
    end
  end

  // Reads of a row finish after its header, and the walk of the last row
  // starts once, after the last header and before its reads finish
  always_comb begin
    if (i_rst_n && i_row_done) begin
      assume (running_r && done_r < headers_r && (ptr_ended_r || done_r + 1'b1 < out_height_r));
    end
    if (i_rst_n && i_ptr_end) begin
      assume (running_r && !ptr_ended_r && !i_header && headers_r == out_height_r && done_r < out_height_r);
    end
  end

  l_frame :
  assert property (@(posedge i_clk)
    !i_rst_n || (u_dut.running_r == running_r && u_dut.height_r == height_r
                 && u_dut.out_height_r == out_height_r && u_dut.done_rows_r == done_r
                 && u_dut.base_r == base_r && u_dut.cbase_r == cbase_r
                 && done_r <= headers_r && headers_r <= out_height_r
                 && (running_r || (!u_dut.ended_r && u_dut.ptr_r == '0 && u_dut.ptgt_r == '0
                                   && u_dut.qvalid_r == '0 && u_dut.zrel_r == '0
                                   && u_dut.lrel_r == '0 && u_dut.crel_r == '0))
                 && (!running_r || (height_r != '0 && !height_r[0] && int'(height_r) <= MAX_HEIGHT
                                    && out_height_r != '0 && int'(out_height_r) <= MAX_HEIGHT))
                 && (!ptr_ended_r || headers_r == out_height_r)
                 && (!running_r || ptr_ended_r || done_r < out_height_r)
                 && (!ptr_ended_r || (u_dut.base_next_r == base_r + row_t'(height_r)
                                      && u_dut.cbase_next_r == cbase_r + crow_t'(height_r >> 1)))));
  l_pointer :
  assert property (@(posedge i_clk)
    !i_rst_n || ((ptr_ended_r || !u_dut.ended_r) && (ptr_ended_r == (u_dut.ptgt_r == height_r && running_r))
                 && u_dut.ptr_r <= u_dut.ptgt_r && u_dut.ptgt_r <= height_r));
  l_queue :
  assert property (@(posedge i_clk)
    !i_rst_n || ((u_dut.qvalid_r[0] || !u_dut.qvalid_r[1])
                 && (!u_dut.qvalid_r[0] || (u_dut.qrow_r[0] < headers_r
                                            && dim_t'(u_dut.qlo_r[0]) <= u_dut.ptgt_r
                                            && dim_t'(u_dut.qlo_r[0]) >= u_dut.zrel_r))
                 && (!u_dut.qvalid_r[1] || (u_dut.qrow_r[0] < u_dut.qrow_r[1]
                                            && u_dut.qrow_r[1] < headers_r
                                            && u_dut.qlo_r[0] <= u_dut.qlo_r[1]
                                            && dim_t'(u_dut.qlo_r[1]) <= u_dut.ptgt_r))
                 && (u_dut.ended_r || u_dut.zrel_r <= u_dut.ptgt_r)
                 && (!u_dut.ended_r || (!u_dut.qvalid_r[0] && done_r == out_height_r))));
  l_release :
  assert property (@(posedge i_clk)
    !i_rst_n || (u_dut.zrel_r <= height_r && u_dut.crel_r == (u_dut.lrel_r >> 1)
                 && (u_dut.ended_r || u_dut.lrel_r == luma_need(
      u_dut.zrel_r
  )) && (!u_dut.ended_r || (u_dut.zrel_r == height_r && u_dut.lrel_r == height_r)) && release_row == zsum_r &&
      need.lrow == lsum_r && need.crow == csum_r));
  l_tag :
  assert property (@(posedge i_clk)
    !i_rst_n || !running_r || !tagged_r || u_dut.ended_r || done_r > watch_r
    || (u_dut.zrel_r <= tag_lo_r && headers_r > watch_r
        && (!u_dut.qvalid_r[0] || u_dut.qrow_r[0] > watch_r || dim_t'(u_dut.qlo_r[0]) <= tag_lo_r)
        && (!u_dut.qvalid_r[1] || u_dut.qrow_r[1] > watch_r || dim_t'(u_dut.qlo_r[1]) <= tag_lo_r)));

  // Frame bases are even, so the CbCr base is the luma base halved.
  l_base_half :
  assert property (@(posedge i_clk) !i_rst_n || (!base_r[0] && cbase_r == base_r[CROW_BITS:1]));

  // The watched row lies in its frame, so its offset from the frame base
  // also fits a running row number.
  l_tag_range :
  assert property (@(posedge i_clk) !i_rst_n || !tagged_r || tag_lo_r < height_r);

  p_moved_forward :
  assert property (@(posedge i_clk) !i_rst_n || moved_forward);
  p_in_frame :
  assert property (@(posedge i_clk) !i_rst_n || in_frame);
  p_idle_held :
  assert property (@(posedge i_clk) !i_rst_n || idle_held);
  p_end_all :
  assert property (@(posedge i_clk) !i_rst_n || end_all);
  p_watched_held :
  assert property (@(posedge i_clk) !i_rst_n || watched_held);
  p_chroma_half :
  assert property (@(posedge i_clk) !i_rst_n || chroma_half);
`else
  p_moved_forward :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) moved_forward)
  else $error("rev_rel: a release moved back, rows released twice");
  p_in_frame :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) in_frame)
  else $error("rev_rel: release %0d outside the frame from row %0d", $sampled(release_row), $sampled(base_r));
  p_idle_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) idle_held)
  else $error("rev_rel: release %0d between frames, expected %0d", $sampled(release_row), $sampled(base_r));
  p_end_all :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) end_all)
  else
    $error("rev_rel: frame retired after %0d of %0d output rows", $sampled(done_r), $sampled(out_height_r));
  p_watched_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) watched_held)
  else
    $error(
        "rev_rel: release %0d past row %0d while output row %0d reads",
        $sampled(
            release_row
        ),
        $sampled(
            base_r + row_t'(tag_lo_r)
        ),
        watch_r
    );
  p_chroma_half :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) chroma_half)
  else $error("rev_rel: CbCr need %0d is not half the luma need %0d", $sampled(need.crow), $sampled(need.lrow));
`endif

endmodule
