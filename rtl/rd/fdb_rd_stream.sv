// ============================================================================
// fdb_rd_stream.sv : burst sequencer of one reference plane
// ============================================================================

module fdb_rd_stream
  import fdb_pkg::*;
#(
    parameter  int PLANE          = 0,
    localparam int BURST_IDX_BITS = $clog2(BURST_BEATS),
    localparam int BLOCK_BITS     = WORD_IDX_BITS - BURST_IDX_BITS,
    localparam bit MESH           = (PLANE == int'(PLANE_E0_M)) || (PLANE == int'(PLANE_E1_M)),
    localparam bit CHROMA         = (PLANE == int'(PLANE_R0_C)) || (PLANE == int'(PLANE_R1_C)),
    localparam int RUN_BITS       = MESH ? KNOT_ROW_BITS : CHROMA ? CROW_BITS : ROW_BITS
) (
    input  logic                       i_clk,
    input  logic                       i_rst_n,
    input  bank_t [               1:0] i_bank,
    input  logic                       i_isp_started,
    input  logic  [      SEQ_BITS-1:0] i_isp_frame,
    input  logic  [              15:0] i_isp_rows,
    input  logic  [      RUN_BITS-1:0] i_free,
    input  logic                       i_grant,
    output logic                       o_request,
    output logic                       o_active,
    output logic  [ AXI_ADDR_BITS-1:0] o_addr,
    output logic  [BURST_IDX_BITS-1:0] o_last_beat,
    output logic  [    BLOCK_BITS-1:0] o_word_block,
    output logic  [ TEX_SLOT_BITS-1:0] o_ring_slot,
    output logic                       o_row_end,
    output logic                       o_bank,
    output logic                       o_frame_end,
    output logic                       o_skip,
    output logic  [      SEQ_BITS-1:0] o_frames
);

  localparam int KIND_CHROMA = 1;
  localparam int KIND_DEPTH = 2;
  localparam int KIND_MESH = 3;
  localparam int KIND = MESH ? KIND_MESH : PLANE % 3;
  localparam int REF = MESH ? 0 : PLANE / 3;

  localparam int ROW_BEAT_BITS = WORD_IDX_BITS + 1;
  localparam int ALIGN_BITS = 8;
  localparam int LINE_BITS = AXI_ADDR_BITS - ALIGN_BITS;
  localparam int RING_ROWS = (KIND == KIND_CHROMA) ? TEX_CROWS : TEX_ROWS;
  localparam int NEED_STEP = (KIND == KIND_CHROMA) ? 2 : 1;

  // ==========================================================================
  // Frame state
  // ==========================================================================
  logic                       active_r;
  logic                       active_nxt;
  logic   [     SEQ_BITS-1:0] frame_r;
  logic   [     SEQ_BITS-1:0] frame_nxt;
  logic   [     SEQ_BITS-1:0] isp_frame_r;
  logic   [     SEQ_BITS-1:0] isp_frame_nxt;
  logic   [AXI_ADDR_BITS-1:0] addr_r;
  logic   [AXI_ADDR_BITS-1:0] addr_nxt;
  logic   [    LINE_BITS-1:0] row_line_r;
  logic   [    LINE_BITS-1:0] row_line_nxt;
  logic   [  31-ALIGN_BITS:0] stride_r;
  logic   [  31-ALIGN_BITS:0] stride_nxt;
  logic   [ROW_BEAT_BITS-1:0] row_beats_r;
  logic   [ROW_BEAT_BITS-1:0] row_beats_nxt;
  logic   [ROW_BEAT_BITS-1:0] remain_r;
  logic   [ROW_BEAT_BITS-1:0] remain_nxt;
  logic   [   BLOCK_BITS-1:0] block_r;
  logic   [   BLOCK_BITS-1:0] block_nxt;
  logic   [     DIM_BITS-1:0] rows_left_r;
  logic   [     DIM_BITS-1:0] rows_left_nxt;
  logic   [             15:0] need_r;
  logic   [             15:0] need_nxt;
  logic   [     RUN_BITS-1:0] run_row_r;
  logic   [     RUN_BITS-1:0] run_row_nxt;
  logic   [     RUN_BITS-1:0] run_row_up_r;
  logic   [TEX_SLOT_BITS-1:0] ring_r;
  logic   [TEX_SLOT_BITS-1:0] ring_nxt;
  logic                       request_r;
  logic                       request_nxt;
  logic                       grant_r;
  logic   [     RUN_BITS-1:0] free_r;
  logic   [    LINE_BITS-1:0] next_row;

  // Only the job fields of this plane are read from the selected bank.
  /* verilator lint_off UNUSEDSIGNAL */
  bank_t                      bank_sel;
  /* verilator lint_on UNUSEDSIGNAL */
  plane_t                     plane_sel;
  logic                       start;
  logic                       row_end;
  logic                       frame_end;
  logic   [     SEQ_BITS-1:0] isp_ahead;
  logic   [     RUN_BITS-1:0] free_ahead;
  logic                       isp_ok;
  logic                       free_ok;

  // ==========================================================================
  // Frame start
  // ==========================================================================
  assign bank_sel  = i_bank[frame_r[0]];
  assign plane_sel = bank_sel.job.plane[PLANE];
  assign start     = !active_r && bank_sel.valid && (bank_sel.job.seq == frame_r);

  // ==========================================================================
  // Burst position
  // ==========================================================================
  assign row_end   = (remain_r <= ROW_BEAT_BITS'(BURST_BEATS));
  assign frame_end = row_end && (rows_left_r == DIM_BITS'(1));

  // A grant takes effect one cycle late from grant_r, so that the arbiter
  // drives only this register and not the whole stream state. Addresses
  // and strides are multiples of 256 bytes, so they are kept in lines of
  // 256 bytes. The running row count is incremented a cycle ahead in a
  // register without reset, because synthesis otherwise folds the reset into
  // its carry chain.
  assign next_row  = row_line_r + LINE_BITS'(stride_r);

  always_comb begin
    active_nxt    = active_r;
    frame_nxt     = frame_r;
    isp_frame_nxt = isp_frame_r;
    addr_nxt      = addr_r;
    row_line_nxt  = row_line_r;
    stride_nxt    = stride_r;
    row_beats_nxt = row_beats_r;
    remain_nxt    = remain_r;
    block_nxt     = block_r;
    rows_left_nxt = rows_left_r;
    need_nxt      = need_r;
    run_row_nxt   = run_row_r;
    ring_nxt      = ring_r;

    if (start) begin
      active_nxt    = 1'b1;
      isp_frame_nxt = bank_sel.job.isp_frame[REF];
      addr_nxt      = plane_sel.addr;
      row_line_nxt  = plane_sel.addr[AXI_ADDR_BITS-1:ALIGN_BITS];
      stride_nxt    = plane_sel.stride[31:ALIGN_BITS];
      row_beats_nxt = bank_sel.job.width[ROW_BEAT_BITS+3:4];
      remain_nxt    = bank_sel.job.width[ROW_BEAT_BITS+3:4];
      block_nxt     = '0;
      need_nxt      = 16'(NEED_STEP);
      if (KIND == KIND_CHROMA) begin
        rows_left_nxt = {1'b0, bank_sel.job.height[DIM_BITS-1:1]};
      end else begin
        rows_left_nxt = bank_sel.job.height;
      end

      // Mesh rows: ceil(OUT_H / 32) + 1 knot rows of ceil((OUT_W / 32 + 1) / 4)
      // beats, none when the job has no mesh
      if (KIND == KIND_MESH) begin
        row_beats_nxt = ROW_BEAT_BITS'(bank_sel.job.out_width >> 7) + 1'b1;
        remain_nxt    = ROW_BEAT_BITS'(bank_sel.job.out_width >> 7) + 1'b1;
        rows_left_nxt = (bank_sel.job.out_height + DIM_BITS'(2 * CELL - 1)) >> CELL_LOG2;
        if (!bank_sel.job.mesh_en) begin
          active_nxt = 1'b0;
          frame_nxt  = frame_r + 1'b1;
        end
      end
    end

    if (grant_r) begin
      if (row_end) begin
        addr_nxt      = {next_row, ALIGN_BITS'(0)};
        row_line_nxt  = next_row;
        remain_nxt    = row_beats_r;
        block_nxt     = '0;
        rows_left_nxt = rows_left_r - 1'b1;
        need_nxt      = need_r + 16'(NEED_STEP);
        run_row_nxt   = run_row_up_r;
        ring_nxt      = (int'(ring_r) == RING_ROWS - 1) ? '0 : ring_r + 1'b1;
        if (frame_end) begin
          active_nxt = 1'b0;
          frame_nxt  = frame_r + 1'b1;
        end
      end else begin
        addr_nxt   = {addr_r[AXI_ADDR_BITS-1:ALIGN_BITS] + 1'b1, ALIGN_BITS'(0)};
        remain_nxt = remain_r - ROW_BEAT_BITS'(BURST_BEATS);
        block_nxt  = block_r + 1'b1;
      end
    end
  end

  // ==========================================================================
  // Row readiness
  // ==========================================================================
  // A grant changes the row under test, so the stream drops its request for
  // the two cycles after a grant and re-evaluates from the new position. The
  // free limit is taken from a register, which is safe because it only
  // moves forward.
  assign isp_ahead = i_isp_frame - isp_frame_r;
  assign isp_ok     = (KIND == KIND_MESH) || (i_isp_started &&
                      ((!isp_ahead[SEQ_BITS-1] && (isp_ahead != '0)) ||
                       ((isp_ahead == '0) && (i_isp_rows >= need_r))));
  assign free_ahead = free_r - run_row_r;
  assign free_ok = (KIND == KIND_DEPTH) || (!free_ahead[RUN_BITS-1] && (free_ahead != '0));

  assign request_nxt = active_r && !i_grant && !grant_r && isp_ok && free_ok;

  // ==========================================================================
  // Registers
  // ==========================================================================
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      active_r  <= 1'b0;
      frame_r   <= '0;
      run_row_r <= '0;
      ring_r    <= '0;
      request_r <= 1'b0;
      grant_r   <= 1'b0;
      free_r    <= '0;
    end else begin
      active_r  <= active_nxt;
      frame_r   <= frame_nxt;
      run_row_r <= run_row_nxt;
      ring_r    <= ring_nxt;
      request_r <= request_nxt;
      grant_r   <= i_grant;
      free_r    <= i_free;
    end
  end

  always_ff @(posedge i_clk) begin
    isp_frame_r  <= isp_frame_nxt;
    addr_r       <= addr_nxt;
    row_line_r   <= row_line_nxt;
    run_row_up_r <= run_row_r + 1'b1;
    stride_r     <= stride_nxt;
    row_beats_r  <= row_beats_nxt;
    remain_r     <= remain_nxt;
    block_r      <= block_nxt;
    rows_left_r  <= rows_left_nxt;
    need_r       <= need_nxt;
  end

  // ==========================================================================
  // Outputs
  // ==========================================================================
  assign o_request = request_r;
  assign o_active = active_r;
  assign o_addr = addr_r;
  assign o_last_beat  = row_end ? BURST_IDX_BITS'(remain_r - 1'b1) : BURST_IDX_BITS'(BURST_BEATS - 1);
  assign o_word_block = block_r;
  assign o_ring_slot = ring_r;
  assign o_row_end = row_end;
  assign o_bank = frame_r[0];
  assign o_frame_end = frame_end;
  assign o_skip = start && (KIND == KIND_MESH) && !bank_sel.job.mesh_en;
  assign o_frames = frame_r;

  // ==========================================================================
  // Assertions
  // ==========================================================================
`ifndef SYNTHESIS
  a_grant_requested :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_grant |-> (request_r && active_r))
  else $error("grant without a request");
  a_grant_spaced :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_grant |=> !i_grant [* 2])
  else $error("second grant before the first took effect");
  a_width_legal :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    start |-> ((bank_sel.job.width[5:0] == '0) && (bank_sel.job.width != '0) &&
               (int'(bank_sel.job.width) <= MAX_WIDTH)))
  else $error("frame width not a multiple of 64 within MAX_WIDTH");
  a_height_legal :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    start |-> ((bank_sel.job.height[0] == 1'b0) && (bank_sel.job.height != '0)))
  else $error("frame height not even and non-zero");
  a_out_size_legal :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (start && KIND == KIND_MESH && bank_sel.job.mesh_en) |->
      ((bank_sel.job.out_width[5:0] == '0) && (bank_sel.job.out_width != '0) &&
       (bank_sel.job.out_width <= bank_sel.job.width) &&
       (bank_sel.job.out_height[0] == 1'b0) && (bank_sel.job.out_height != '0) &&
       (bank_sel.job.out_height <= bank_sel.job.height)))
  else $error("output size out of range for a mesh job");
  a_align :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (start && ((KIND != KIND_MESH) || bank_sel.job.mesh_en)) |->
      ((plane_sel.addr[7:0] == '0) && (plane_sel.stride[7:0] == '0)))
  else $error("plane base or stride not a multiple of 256 bytes");
  a_burst_aligned :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) active_r |-> (addr_r[7:0] == '0))
  else $error("burst address not on a 256-byte boundary");
  a_remain_legal :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    active_r |-> (((KIND == KIND_MESH) || (remain_r[1:0] == '0)) && (remain_r != '0)))
  else $error("beats left in the row not a multiple of four");

  // Running rows stay at or below the free limit, which leads them by at
  // most two frames and the ring, or by the knot buffer.
  if (KIND != KIND_DEPTH) begin : g_free_check
    localparam int FREE_LEAD = MESH ? KNOT_SLOTS : (KIND == KIND_CHROMA) ? MAX_HEIGHT + TEX_CROWS
                                                                         : ROW_SPAN;

    a_free_distance :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !free_ahead[RUN_BITS-1] && (int'(free_ahead) <= FREE_LEAD))
    else $error("plane %0d: free limit %0d too far from row %0d", PLANE, free_r, run_row_r);
  end
`endif

endmodule
