// ============================================================================
// fdb_wr.sv : eye plane write engine
// ============================================================================

module fdb_wr
  import fdb_pkg::*;
  import fdb_back_pkg::*;
(
    input  logic                                    i_clk,
    input  logic                                    i_rst_n,
    input  bank_t [              1:0]               i_bank,
    input  logic  [              1:0]               i_bank_complete,
    input  logic  [              1:0]               i_valid,
    output logic  [              1:0]               o_ready,
    input  opix_t [              1:0]               i_pix,
    output logic                                    o_wr_awvalid,
    input  logic                                    i_wr_awready,
    output logic  [   WR_ID_BITS-1:0]               o_wr_awid,
    output logic  [AXI_ADDR_BITS-1:0]               o_wr_awaddr,
    output logic  [ AXI_LEN_BITS-1:0]               o_wr_awlen,
    output logic  [              2:0]               o_wr_awsize,
    output logic  [              1:0]               o_wr_awburst,
    output logic                                    o_wr_wvalid,
    input  logic                                    i_wr_wready,
    output logic  [AXI_DATA_BITS-1:0]               o_wr_wdata,
    output logic  [AXI_STRB_BITS-1:0]               o_wr_wstrb,
    output logic                                    o_wr_wlast,
    input  logic                                    i_wr_bvalid,
    output logic                                    o_wr_bready,
    input  logic  [   WR_ID_BITS-1:0]               i_wr_bid,
    input  logic  [              1:0]               i_wr_bresp,
    output logic  [              1:0][        15:0] o_eye_rows,
    output logic  [              1:0][SEQ_BITS-1:0] o_eye_seq,
    output logic                                    o_frame_done,
    output logic  [     SEQ_BITS-1:0]               o_frame_done_seq,
    output logic  [     SEQ_BITS-1:0]               o_next_seq,
    input  logic                                    i_fwd_done,
    output logic                                    o_frame_done_bank,
    output logic  [              1:0]               o_bank_release,
    output logic                                    o_wr_err,
    output logic                                    o_wr_err_bank
);

  localparam int WQ_DEPTH = 8;
  localparam int BQ_DEPTH = 32;
  localparam int WOUT_DEPTH = 4;

  // ==========================================================================
  // Packers, one per eye
  // ==========================================================================
  logic   [1:0]                    burst_valid;
  logic   [1:0]                    burst_ready;
  burst_t [1:0]                    burst;
  logic   [1:0]                    beat_ren;
  logic                            beat_plane;
  logic   [1:0][AXI_DATA_BITS-1:0] beat_data;

  for (genvar e = 0; e < 2; e++) begin : g_eye
    fdb_wr_pack #(
        .EYE(e)
    ) u_pack (
        .i_clk        (i_clk),
        .i_rst_n      (i_rst_n),
        .i_bank       (i_bank),
        .i_valid      (i_valid[e]),
        .o_ready      (o_ready[e]),
        .i_pix        (i_pix[e]),
        .o_burst_valid(burst_valid[e]),
        .i_burst_ready(burst_ready[e]),
        .o_burst      (burst[e]),
        .i_beat_ren   (beat_ren[e]),
        .i_beat_plane (beat_plane),
        .o_beat_data  (beat_data[e])
    );
  end

  // ==========================================================================
  // Address channel
  // ==========================================================================
  // An address is loaded only with all of its beats already buffered, and the
  // burst is queued for the data and response sides at the same time. Data
  // may therefore lead its address on the bus, which AXI4 allows.
  logic                        awvalid_r;
  logic   [ AXI_ADDR_BITS-1:0] awaddr_r;
  logic   [BURST_LEN_BITS-1:0] awlen_r;
  logic                        prio_r;
  logic                        wq_ready;
  logic                        bq_ready;
  logic                        aw_load;
  logic                        grant;
  burst_t                      granted;
  wbeat_t                      wq_in;
  bresp_t                      bq_in;

  always_comb begin
    if (burst_valid[0] && burst_valid[1]) begin
      grant = prio_r;
    end else begin
      grant = burst_valid[1];
    end
  end

  assign granted     = burst[grant];
  assign aw_load     = (|burst_valid) && (!awvalid_r || i_wr_awready) && wq_ready && bq_ready;
  assign burst_ready = aw_load ? (grant ? 2'b10 : 2'b01) : 2'b00;

  always_comb begin
    wq_in           = '0;
    wq_in.eye       = grant;
    wq_in.chroma    = granted.chroma;
    wq_in.len       = granted.len;
    bq_in           = '0;
    bq_in.eye       = grant;
    bq_in.row       = granted.row;
    bq_in.seq       = granted.seq;
    bq_in.row_end   = granted.row_end;
    bq_in.frame_end = granted.frame_end;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      awvalid_r <= 1'b0;
      prio_r    <= 1'b0;
    end else begin
      if (aw_load) begin
        awvalid_r <= 1'b1;
        prio_r    <= !grant;
      end else if (i_wr_awready) begin
        awvalid_r <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (aw_load) begin
      awaddr_r <= granted.addr;
      awlen_r  <= granted.len;
    end
  end

  // The valids and BREADY are gated with the reset, because their registers
  // clear only at the edge that ends the first reset cycle.
  assign o_wr_awvalid = awvalid_r && i_rst_n;
  assign o_wr_awid    = '0;
  assign o_wr_awaddr  = awaddr_r;
  assign o_wr_awlen   = AXI_LEN_BITS'(awlen_r);
  assign o_wr_awsize  = AXI_SIZE_32B;
  assign o_wr_awburst = AXI_BURST_INCR;

  // ==========================================================================
  // Data channel
  // ==========================================================================
  logic                              wq_valid;
  logic                              wq_pop;
  wbeat_t                            wq_head;
  /* verilator lint_off UNUSEDSIGNAL */
  logic   [  $clog2(WQ_DEPTH+1)-1:0] wq_level;
  /* verilator lint_on UNUSEDSIGNAL */
  logic   [      BURST_LEN_BITS-1:0] wbeat_r;
  logic                              beat_issue;
  logic                              beat_last;
  logic                              read_r;
  logic                              read_last_r;
  logic   [$clog2(WOUT_DEPTH+1)-1:0] wout_level;
  logic                              wout_ready;
  logic   [         AXI_DATA_BITS:0] wout_data;
  logic                              wout_valid;

  fdb_fifo #(
      .WIDTH($bits(wbeat_t)),
      .DEPTH(WQ_DEPTH)
  ) u_wq (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(aw_load),
      .o_ready(wq_ready),
      .i_data (wq_in),
      .o_valid(wq_valid),
      .i_ready(wq_pop),
      .o_data (wq_head),
      .o_level(wq_level)
  );

  // Beats are read from the buffer only against free output space, so the
  // one-cycle RAM read never needs a stall.
  assign beat_issue = wq_valid && ((int'(wout_level) + int'(read_r)) < WOUT_DEPTH);
  assign beat_last  = (wbeat_r == wq_head.len);
  assign wq_pop     = beat_issue && beat_last;
  assign beat_plane = wq_head.chroma;
  assign beat_ren   = beat_issue ? (wq_head.eye ? 2'b10 : 2'b01) : 2'b00;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wbeat_r <= '0;
      read_r  <= 1'b0;
    end else begin
      read_r <= beat_issue;
      if (beat_issue) begin
        wbeat_r <= beat_last ? '0 : wbeat_r + 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (beat_issue) begin
      read_last_r <= beat_last;
    end
  end

  // The eye select of the beat takes its own copies, one per 32 bits, to
  // bound its fan-out into the multiplexer.
  localparam int EYE_COPIES = AXI_DATA_BITS / 32;

  (* keep *) logic [EYE_COPIES-1:0] read_eye_r;

  logic [AXI_DATA_BITS-1:0] read_beat;

  always_ff @(posedge i_clk) begin
    if (beat_issue) begin
      read_eye_r <= {EYE_COPIES{wq_head.eye}};
    end
  end

  always_comb begin
    for (int i = 0; i < AXI_DATA_BITS; i++) begin
      read_beat[i] = beat_data[read_eye_r[i/32]][i];
    end
  end

  fdb_fifo #(
      .WIDTH(AXI_DATA_BITS + 1),
      .DEPTH(WOUT_DEPTH)
  ) u_wout (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(read_r),
      .o_ready(wout_ready),
      .i_data ({read_last_r, read_beat}),
      .o_valid(wout_valid),
      .i_ready(i_wr_wready),
      .o_data (wout_data),
      .o_level(wout_level)
  );

  assign o_wr_wvalid = wout_valid && i_rst_n;
  assign o_wr_wdata  = wout_data[AXI_DATA_BITS-1:0];
  assign o_wr_wlast  = wout_data[AXI_DATA_BITS];
  assign o_wr_wstrb  = '1;

  // ==========================================================================
  // Response channel
  // ==========================================================================
  logic                            bq_valid;
  bresp_t                          bq_head;
  /* verilator lint_off UNUSEDSIGNAL */
  logic   [$clog2(BQ_DEPTH+1)-1:0] bq_level;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                            b_fire;

  fdb_fifo #(
      .WIDTH($bits(bresp_t)),
      .DEPTH(BQ_DEPTH)
  ) u_bq (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(aw_load),
      .o_ready(bq_ready),
      .i_data (bq_in),
      .o_valid(bq_valid),
      .i_ready(i_wr_bvalid),
      .o_data (bq_head),
      .o_level(bq_level)
  );

  assign o_wr_bready = bq_valid && i_rst_n;
  assign b_fire      = i_wr_bvalid && bq_valid;

  // ==========================================================================
  // Eye row counters
  // ==========================================================================
  // Responses return in issue order on the single ID, and the last luma burst
  // of a row is always the last burst of that row of its eye, so its response
  // completes the row.
  logic [1:0][        15:0] eye_rows_r;
  logic [1:0][SEQ_BITS-1:0] eye_seq_r;
  logic [1:0][SEQ_BITS-1:0] eye_frames_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      eye_rows_r   <= '0;
      eye_seq_r    <= '1;
      eye_frames_r <= '0;
    end else if (b_fire) begin
      if (bq_head.row_end) begin
        if (bq_head.row == '0) begin
          eye_seq_r[bq_head.eye]  <= bq_head.seq;
          eye_rows_r[bq_head.eye] <= 16'd1;
        end else begin
          eye_rows_r[bq_head.eye] <= 16'(bq_head.row) + 16'd1;
        end
      end
      if (bq_head.frame_end) begin
        eye_frames_r[bq_head.eye] <= eye_frames_r[bq_head.eye] + 1'b1;
      end
    end
  end

  assign o_eye_rows = eye_rows_r;
  assign o_eye_seq  = eye_seq_r;

  // ==========================================================================
  // Frame done and errors
  // ==========================================================================
  logic [SEQ_BITS-1:0] done_seq_r;
  logic                done_r;
  logic [SEQ_BITS-1:0] done_out_seq_r;
  logic [         1:0] release_r;
  logic                err_r;
  logic                err_bank_r;
  logic                both_done;

  // The packers may finish a short frame before the generator has written
  // the last fields of its bank, so frame done and the release also wait for
  // the complete bank. The forward side's flag is registered from o_next_seq,
  // so it still describes the previous frame in the cycle after a completion,
  // and a frame therefore never completes in the cycle after another.
  assign both_done = (eye_frames_r[0] != done_seq_r) && (eye_frames_r[1] != done_seq_r)
                     && i_bank_complete[done_seq_r[0]] && i_fwd_done && !done_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      done_seq_r     <= '0;
      done_r         <= 1'b0;
      done_out_seq_r <= '0;
      release_r      <= '0;
      err_r          <= 1'b0;
      err_bank_r     <= 1'b0;
    end else begin
      done_r    <= both_done;
      release_r <= '0;
      if (both_done) begin
        done_seq_r               <= done_seq_r + 1'b1;
        done_out_seq_r           <= done_seq_r;
        release_r[done_seq_r[0]] <= 1'b1;
      end
      err_r <= b_fire && (i_wr_bresp != AXI_RESP_OKAY);
      if (b_fire) begin
        err_bank_r <= bq_head.seq[0];
      end
    end
  end

  assign o_frame_done      = done_r;
  assign o_frame_done_seq  = done_out_seq_r;
  assign o_next_seq        = done_seq_r;
  assign o_frame_done_bank = done_out_seq_r[0];
  assign o_bank_release    = release_r;
  assign o_wr_err          = err_r;
  assign o_wr_err_bank     = err_bank_r;

  // ==========================================================================
  // Assertions
  // ==========================================================================
`ifndef SYNTHESIS
  a_aw_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (o_wr_awvalid && !i_wr_awready) |=> (o_wr_awvalid && $stable(
      o_wr_awaddr
  ) && $stable(
      o_wr_awlen
  )))
  else $error("address changed while stalled");
  a_b_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_wr_bvalid |-> bq_valid)
  else $error("write response with no burst outstanding");
  a_b_id :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_wr_bvalid |-> (i_wr_bid == '0))
  else $error("write response on an unused ID");
  a_wout_space :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) read_r |-> wout_ready)
  else $error("beat read with no output space");
  a_frames_ahead :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    ((eye_frames_r[0] - done_seq_r) <= SEQ_BITS'(2))
    && ((eye_frames_r[1] - done_seq_r) <= SEQ_BITS'(2)))
  else $error("an eye ran more than two frames ahead of frame done");
  a_one_release :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(o_bank_release))
  else $error("two banks released at once");
  a_quiet_in_reset :
  assert property (@(posedge i_clk) !i_rst_n |-> (!o_wr_awvalid && !o_wr_wvalid && !o_wr_bready))
  else $error("write valid or ready high in a reset cycle");
`endif

endmodule
