// ============================================================================
// tb_fdb_rd_fv.sv : random bursts and reordered responses under the checks
// ============================================================================

module tb_fdb_rd_fv;
  import fdb_pkg::*;

  localparam int CYCLES = 200_000;
`ifdef FDB_FV_RD_IDS
  localparam int IDS = `FDB_FV_RD_IDS;
`else
  localparam int IDS = RD_OUTSTANDING;
`endif
  localparam int BEAT_BITS = $clog2(BURST_BEATS);
  localparam int BLOCK_BITS = WORD_IDX_BITS - BEAT_BITS;

  logic                                         clk;
  logic                                         rst_n;
  bank_t [              1:0]                    bank;
  logic                                         arready;
  logic                                         rvalid;
  logic  [   RD_ID_BITS-1:0]                    rid;
  logic  [AXI_DATA_BITS-1:0]                    rdata;
  logic  [              1:0]                    rresp;
  logic                                         tag;
  logic  [    BEAT_BITS-1:0]                    beat;

  // Stream outputs, driven here instead of by the streams. The knot streams
  // 6 and 7 stay idle, and the pose stream 8 takes bursts of 2, 4, 6 or 8 beats.
  localparam int STREAMS = 9;
  localparam int POSE_STREAM = 8;

  logic  [       STREAMS-1:0]                    eligible;
  logic  [       STREAMS-1:0][    BEAT_BITS-1:0] last_beat;
  logic  [       STREAMS-1:0][   BLOCK_BITS-1:0] block;
  logic  [       STREAMS-1:0][AXI_ADDR_BITS-1:0] address;

  fdb_rd_fv #(
      .IDS(IDS)
  ) u_fv (
      .i_clk       (clk),
      .i_rst_n     (rst_n),
      .i_bank      (bank),
      .i_rd_arready(arready),
      .i_rd_rvalid (rvalid),
      .i_rd_rid    (rid),
      .i_rd_rdata  (rdata),
      .i_rd_rresp  (rresp),
      .i_tag       (tag),
      .i_beat      (beat)
  );

  initial begin
    force u_fv.u_dut.eligible = eligible;
    force u_fv.u_dut.stream_last_beat = last_beat;
    force u_fv.u_dut.stream_block = block;
    force u_fv.u_dut.stream_addr = address;
    force u_fv.u_dut.stream_eof = '0;
  end

  // The streams no longer see their grants, so their own checks are off.
  initial begin
    $assertoff(0, u_fv.u_dut.g_stream[0].u_stream);
    $assertoff(0, u_fv.u_dut.g_stream[1].u_stream);
    $assertoff(0, u_fv.u_dut.g_stream[2].u_stream);
    $assertoff(0, u_fv.u_dut.g_stream[3].u_stream);
    $assertoff(0, u_fv.u_dut.g_stream[4].u_stream);
    $assertoff(0, u_fv.u_dut.g_stream[5].u_stream);
    $assertoff(0, u_fv.u_dut.u_pose);
  end

  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  // ==========================================================================
  // Stimulus
  // ==========================================================================
  // Each cycle a beat is sent for a random issued ID, so responses come
  // back in any order and interleave.
  function automatic logic [RD_ID_BITS-1:0] pick_issued();
    int start;
    start = $urandom_range(0, IDS - 1);
    for (int offset = 0; offset < IDS; offset++) begin
      if (u_fv.issued_r[(start+offset)%IDS]) begin
        return RD_ID_BITS'((start + offset) % IDS);
      end
    end
    return '0;
  endfunction

  int resets;
  int grants;
  int beats_out;
  int most_outstanding;
  int most_ids;
  int tag_retires;
  int data_checks;
  int pose_checks;
  int grant_weight;
  int grant_gap[STREAMS];
  int beat_weight;

  initial begin
    resets           = 0;
    grants           = 0;
    beats_out        = 0;
    most_outstanding = 0;
    most_ids         = 0;
    tag_retires      = 0;
    data_checks      = 0;
    pose_checks      = 0;
    grant_weight     = 50;
    beat_weight      = 50;
    rst_n            = 1'b0;
    bank             = '0;
    arready          = 1'b0;
    rvalid           = 1'b0;
    rid              = '0;
    rdata            = '0;
    rresp            = '0;
    tag              = 1'b0;
    beat             = '0;
    eligible         = '0;
    last_beat        = '0;
    block            = '0;
    address          = '0;

    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      @(negedge clk);
      if (cycle < 2 || $urandom_range(0, 19999) == 0) begin
        rst_n        = 1'b0;
        resets       = resets + 1;
        grant_weight = $urandom_range(20, 100);
        beat_weight  = $urandom_range(20, 100);
      end else begin
        rst_n = 1'b1;
      end

      for (int k = 0; k < STREAMS; k++) begin
        // Depth bursts still wait for room in both FIFOs of their reference.
        // A stream does not request in the two cycles after its grant, which
        // the depth reservation relies on, because it is counted one cycle
        // late.
        eligible[k] = $urandom_range(0, 99) < grant_weight && grant_gap[k] == 0 &&
            (k < 6 || k == POSE_STREAM) && (k >= 6 || k % 3 != 2 || u_fv.u_dut.dep_space[k/3]);
        address[k] = {AXI_ADDR_BITS'($urandom), 8'h00};
        last_beat[k] = $urandom_range(0, 1) ? BEAT_BITS'(BURST_BEATS - 1) :
            BEAT_BITS'(BURST_BEATS / 2 - 1);
        block[k] = BLOCK_BITS'($urandom);
        if (k == POSE_STREAM) begin
          last_beat[k] = BEAT_BITS'(2 * $urandom_range(0, 3) + 1);
          block[k]     = '0;
        end
      end
      arready = $urandom_range(0, 3) != 0;
      tag     = $urandom_range(0, 7) == 0;
      beat    = BEAT_BITS'($urandom);
      rid     = pick_issued();
      rvalid  = rst_n && u_fv.rready && u_fv.issued_r[rid] && $urandom_range(0, 99) < beat_weight;
      rresp   = ($urandom_range(0, 99) == 0) ? AXI_RESP_SLVERR : AXI_RESP_OKAY;
      for (int i = 0; i < AXI_DATA_BITS; i += 32) begin
        rdata[i+:32] = $urandom;
      end
    end

    $display(
        "rd sim: %0d cycles, %0d resets, %0d bursts, %0d beats retired, %0d tagged beats, %0d data checks (%0d of pose beats), at most %0d entries held and %0d IDs out",
        CYCLES, resets, grants, beats_out, tag_retires, data_checks, pose_checks, most_outstanding,
        most_ids);
    if (pose_checks == 0) begin
      $error("rd sim: no pose beat checked");
    end
    $finish;
  end

  always @(posedge clk) begin
    for (int k = 0; k < STREAMS; k++) begin
      if (!rst_n) begin
        grant_gap[k] <= 0;
      end else if (u_fv.u_dut.stream_grant[k]) begin
        grant_gap[k] <= 2;
      end else if (grant_gap[k] > 0) begin
        grant_gap[k] <= grant_gap[k] - 1;
      end
    end
  end

  always @(posedge clk) begin
    if (rst_n && u_fv.grant) begin
      grants <= grants + 1;
    end
    if (rst_n && u_fv.retire) begin
      beats_out <= beats_out + 1;
    end
    if (rst_n && u_fv.tag_retire) begin
      tag_retires <= tag_retires + 1;
    end
    if (rst_n && u_fv.out_watch_r) begin
      data_checks <= data_checks + 1;
    end
    if (rst_n && u_fv.pose_watch_r) begin
      pose_checks <= pose_checks + 1;
    end
    if (rst_n && int'(u_fv.u_dut.count_r) > most_outstanding) begin
      most_outstanding <= int'(u_fv.u_dut.count_r);
    end
    if (rst_n && IDS - $countones(u_fv.u_dut.id_free_r) > most_ids) begin
      most_ids <= IDS - $countones(u_fv.u_dut.id_free_r);
    end
  end

endmodule
