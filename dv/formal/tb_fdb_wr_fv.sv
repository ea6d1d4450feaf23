// ============================================================================
// tb_fdb_wr_fv.sv : random bursts and channel stalls under the checks
// ============================================================================

module tb_fdb_wr_fv;
  import fdb_pkg::*;
  import fdb_back_pkg::*;

  localparam int CYCLES = 200_000;

  logic                            clk;
  logic                            rst_n;
  logic                            awready;
  logic                            wready;
  logic                            bvalid;
  logic   [1:0]                    bresp;
  logic                            tag;

  // Packer outputs, driven here instead of by the packers
  logic   [1:0]                    offered;
  burst_t [1:0]                    offer;
  logic   [1:0][AXI_DATA_BITS-1:0] beat_data;
  logic   [1:0]                    read_plane;

  fdb_wr_fv u_fv (
      .i_clk       (clk),
      .i_rst_n     (rst_n),
      .i_wr_awready(awready),
      .i_wr_wready (wready),
      .i_wr_bvalid (bvalid),
      .i_wr_bresp  (bresp),
      .i_tag       (tag)
  );

  initial begin
    force u_fv.u_dut.burst_valid = offered;
    force u_fv.u_dut.burst = offer;
    force u_fv.u_dut.beat_data = beat_data;
  end

  // The packers no longer see their grants, so their own checks are off.
  initial begin
    $assertoff(0, u_fv.u_dut.g_eye[0].u_pack);
    $assertoff(0, u_fv.u_dut.g_eye[1].u_pack);
  end

  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  // ==========================================================================
  // Stimulus
  // ==========================================================================
  // Bursts never end a frame, because both eyes must finish frames together
  // and frame done is outside this check.
  function automatic burst_t random_burst();
    burst_t result;
    result.chroma    = $urandom_range(0, 1) == 1;
    result.len       = BURST_LEN_BITS'($urandom);
    result.addr      = {AXI_ADDR_BITS'($urandom), 8'h00};
    result.row       = DIM_BITS'($urandom_range(0, 15));
    result.seq       = SEQ_BITS'($urandom);
    result.row_end   = $urandom_range(0, 3) == 0;
    result.frame_end = 1'b0;
    return result;
  endfunction

  function automatic logic [AXI_DATA_BITS-1:0] random_beat(input logic eye, input logic plane);
    logic [AXI_DATA_BITS-1:0] bits;
    for (int i = 0; i < AXI_DATA_BITS; i += 32) begin
      bits[i+:32] = $urandom;
    end
    bits[AXI_DATA_BITS-1-:2] = {eye, plane};
    return bits;
  endfunction

  int resets;
  int bursts;
  int responses;
  int tag_answers;
  int burst_weight;
  int stall_weight;

  initial begin
    resets       = 0;
    bursts       = 0;
    responses    = 0;
    tag_answers  = 0;
    burst_weight = 50;
    stall_weight = 30;
    rst_n        = 1'b0;
    awready      = 1'b0;
    wready       = 1'b0;
    bvalid       = 1'b0;
    bresp        = AXI_RESP_OKAY;
    tag          = 1'b0;
    offered      = '0;
    offer        = '0;
    beat_data    = '0;
    read_plane   = '0;

    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      @(negedge clk);
      if (cycle < 2 || $urandom_range(0, 9999) == 0) begin
        rst_n        = 1'b0;
        resets       = resets + 1;
        burst_weight = $urandom_range(10, 90);
        stall_weight = $urandom_range(0, 60);
        offered      = '0;
      end else begin
        rst_n = 1'b1;
      end

      for (int eye = 0; eye < 2; eye++) begin
        if (!offered[eye] && $urandom_range(0, 99) < burst_weight) begin
          offered[eye] = 1'b1;
          offer[eye]   = random_burst();
        end
        beat_data[eye] = random_beat(1'(eye), read_plane[eye]);
      end
      awready = $urandom_range(0, 99) >= stall_weight;
      wready = $urandom_range(0, 99) >= stall_weight;
      bvalid  = rst_n && u_fv.aw_owed_r < u_fv.b_owed_r && u_fv.w_owed_r < u_fv.b_owed_r
             && $urandom_range(0, 99) >= stall_weight;
      bresp = ($urandom_range(0, 99) == 0) ? AXI_RESP_SLVERR : AXI_RESP_OKAY;
      tag = $urandom_range(0, 3) == 0;
    end

    $display(
        "wr sim: %0d cycles, %0d resets, %0d bursts, %0d responses, %0d tagged bursts answered",
        CYCLES, resets, bursts, responses, tag_answers);
    $finish;
  end

  // Taken bursts leave the packer, and a read beat stays on its output until the next read
  always @(posedge clk) begin
    for (int eye = 0; eye < 2; eye++) begin
      if (offered[eye] && u_fv.u_dut.burst_ready[eye]) begin
        offered[eye] <= 1'b0;
      end
      if (u_fv.u_dut.beat_ren[eye]) begin
        read_plane[eye] <= u_fv.u_dut.beat_plane;
      end
    end
    if (rst_n && u_fv.accept) begin
      bursts <= bursts + 1;
    end
    if (rst_n && u_fv.b_fire) begin
      responses <= responses + 1;
    end
    if (rst_n && u_fv.tag_b) begin
      tag_answers <= tag_answers + 1;
    end
  end

endmodule
