// ============================================================================
// fdb_rd_pose.sv : burst sequencer of the two pose tables
// ============================================================================

module fdb_rd_pose
  import fdb_pkg::*;
#(
    localparam int BURST_IDX_BITS = $clog2(BURST_BEATS)
) (
    input  logic                       i_clk,
    input  logic                       i_rst_n,
    input  bank_t [               1:0] i_bank,
    input  logic  [               1:0] i_free,
    input  logic                       i_grant,
    output logic                       o_request,
    output logic                       o_active,
    output logic  [ AXI_ADDR_BITS-1:0] o_addr,
    output logic  [BURST_IDX_BITS-1:0] o_last_beat,
    output logic                       o_ref,
    output logic                       o_bank,
    output logic                       o_frame_end,
    output logic                       o_skip,
    output logic  [      SEQ_BITS-1:0] o_frames
);

  localparam int ALIGN_BITS = 8;
  localparam int LINE_BITS = AXI_ADDR_BITS - ALIGN_BITS;
  localparam int BURST_ENTRIES = BURST_BYTES / POSE_ENTRY_BYTES;
  localparam int COUNT_BITS = $clog2(BURST_ENTRIES + 1);
  localparam int CREDIT_BITS = $clog2(POSE_BUF_ENTRIES + 1);

  // ==========================================================================
  // Frame state
  // ==========================================================================
  logic                                        active_r;
  logic                                        active_nxt;
  logic  [      SEQ_BITS-1:0]                  frame_r;
  logic  [      SEQ_BITS-1:0]                  frame_nxt;
  logic                                        ref_r;
  logic                                        ref_nxt;
  logic  [               1:0][  LINE_BITS-1:0] line_r;
  logic  [               1:0][  LINE_BITS-1:0] line_nxt;
  logic  [STRIP_IDX_BITS-1:0]                  left_r;
  logic  [STRIP_IDX_BITS-1:0]                  left_nxt;
  logic  [               1:0][CREDIT_BITS-1:0] credit_r;
  logic  [               1:0][CREDIT_BITS-1:0] credit_nxt;
  logic                                        request_r;
  logic                                        request_nxt;
  logic                                        grant_r;

  // Only the strip fields of the job are read from the selected bank.
  /* verilator lint_off UNUSEDSIGNAL */
  bank_t                                       bank_sel;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                                        start;
  logic  [    COUNT_BITS-1:0]                  entries;
  logic                                        table_end;

  assign bank_sel = i_bank[frame_r[0]];
  assign start = !active_r && bank_sel.valid && (bank_sel.job.seq == frame_r);

  // ==========================================================================
  // Burst size
  // ==========================================================================
  // Both tables hold NS entries, so one count of entries left serves the
  // burst of reference 0 and the matching burst of reference 1.
  assign entries   = (left_r >= STRIP_IDX_BITS'(BURST_ENTRIES)) ? COUNT_BITS'(BURST_ENTRIES) :
                                                                 COUNT_BITS'(left_r);
  assign table_end = (left_r <= STRIP_IDX_BITS'(BURST_ENTRIES));

  // ==========================================================================
  // Sequencing
  // ==========================================================================
  always_comb begin
    active_nxt = active_r;
    frame_nxt  = frame_r;
    ref_nxt    = ref_r;
    line_nxt   = line_r;
    left_nxt   = left_r;
    credit_nxt = credit_r;

    if (start) begin
      ref_nxt  = 1'b0;
      left_nxt = bank_sel.job.strips;
      for (int r = 0; r < 2; r++) begin
        line_nxt[r] = bank_sel.job.pose_addr[r][AXI_ADDR_BITS-1:ALIGN_BITS];
      end
      if (bank_sel.job.strip_en) begin
        active_nxt = 1'b1;
      end else begin
        frame_nxt = frame_r + 1'b1;
      end
    end

    // Reference 0 goes first, so a table pair ends on a grant of reference 1.
    if (grant_r) begin
      line_nxt[ref_r] = line_r[ref_r] + 1'b1;
      ref_nxt         = !ref_r;
      if (ref_r) begin
        left_nxt = left_r - STRIP_IDX_BITS'(entries);
        if (table_end) begin
          active_nxt = 1'b0;
          frame_nxt  = frame_r + 1'b1;
        end
      end
    end

    // Credits are taken for the whole burst one cycle after its grant. The
    // request stays low in that cycle, so the late count admits no burst.
    for (int r = 0; r < 2; r++) begin
      credit_nxt[r] = credit_r[r] + CREDIT_BITS'(i_free[r])
                    - ((grant_r && (int'(ref_r) == r)) ? CREDIT_BITS'(entries) : '0);
    end
  end

  assign request_nxt = active_r && !i_grant && !grant_r &&
                       (credit_r[ref_r] >= CREDIT_BITS'(entries));

  // ==========================================================================
  // Registers
  // ==========================================================================
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      active_r  <= 1'b0;
      frame_r   <= '0;
      ref_r     <= 1'b0;
      request_r <= 1'b0;
      grant_r   <= 1'b0;
      for (int r = 0; r < 2; r++) begin
        credit_r[r] <= CREDIT_BITS'(POSE_BUF_ENTRIES);
      end
    end else begin
      active_r  <= active_nxt;
      frame_r   <= frame_nxt;
      ref_r     <= ref_nxt;
      request_r <= request_nxt;
      grant_r   <= i_grant;
      credit_r  <= credit_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    line_r <= line_nxt;
    left_r <= left_nxt;
  end

  // ==========================================================================
  // Outputs
  // ==========================================================================
  assign o_request   = request_r;
  assign o_active    = active_r;
  assign o_addr      = {line_r[ref_r], ALIGN_BITS'(0)};
  assign o_last_beat = BURST_IDX_BITS'(POSE_ENTRY_BEATS * int'(entries) - 1);
  assign o_ref       = ref_r;
  assign o_bank      = frame_r[0];
  assign o_frame_end = table_end && ref_r;
  assign o_skip      = start && !bank_sel.job.strip_en;
  assign o_frames    = frame_r;

  // ==========================================================================
  // Assertions
  // ==========================================================================
`ifndef SYNTHESIS
  a_grant_requested :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_grant |-> (request_r && active_r))
  else $error("pose grant without a request");
  a_grant_spaced :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_grant |=> !i_grant [* 2])
  else $error("second pose grant before the first took effect");
  a_strips_legal :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (start && bank_sel.job.strip_en) |-> (bank_sel.job.strips != '0))
  else $error("pose tables of no entries");
  a_table_align :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (start && bank_sel.job.strip_en) |->
      ((bank_sel.job.pose_addr[0][7:0] == '0) && (bank_sel.job.pose_addr[1][7:0] == '0)))
  else $error("pose table base not a multiple of 256 bytes");
  a_burst_entries :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    active_r |-> ((entries != '0) && (int'(entries) <= BURST_ENTRIES)))
  else $error("pose burst of %0d entries", entries);
  a_credit_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (int'(credit_r[0]) <= POSE_BUF_ENTRIES) && (int'(credit_r[1]) <= POSE_BUF_ENTRIES))
  else $error("pose credits above the buffer size");
  a_credit_taken :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    grant_r |-> (credit_r[ref_r] >= CREDIT_BITS'(entries)))
  else $error("pose burst granted without credits for every entry");
  a_free_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (!i_free[0] || (int'(credit_r[0]) < POSE_BUF_ENTRIES)) &&
    (!i_free[1] || (int'(credit_r[1]) < POSE_BUF_ENTRIES)))
  else $error("pose entry freed while none was held");
`endif

endmodule
