// ============================================================================
// tb_fdb_wr_pack_fv.sv : random frames and beat reads under the checks
// ============================================================================

module tb_fdb_wr_pack_fv;
  import fdb_pkg::*;
  import fdb_back_pkg::*;

  localparam int CYCLES = 200_000;

  logic        clk;
  logic        rst_n;
  bank_t [1:0] bank;
  logic        valid;
  opix_t       pix;
  logic        burst_ready;
  logic        beat_ren;
  logic        beat_plane;
  logic        tag;

  fdb_wr_pack_fv u_fv (
      .i_clk        (clk),
      .i_rst_n      (rst_n),
      .i_bank       (bank),
      .i_valid      (valid),
      .i_pix        (pix),
      .i_burst_ready(burst_ready),
      .i_beat_ren   (beat_ren),
      .i_beat_plane (beat_plane),
      .i_tag        (tag)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  // ==========================================================================
  // Stimulus
  // ==========================================================================
  // Both banks offer the frame that the packer waits for.
  // Each reset draws a frame width, at least 64 pixels as the push checks
  // require, and each frame draws its height and planes.
  logic [DIM_BITS-1:0] width;

  function automatic job_t random_job();
    job_t job;
    job        = '0;
    job.height     = DIM_BITS'(2 * $urandom_range(1, 3));
    job.width      = width;
    job.out_height = job.height;
    job.out_width  = width;
    for (int plane = 0; plane < NUM_PLANES; plane++) begin
      job.plane[plane].addr   = {AXI_ADDR_BITS'($urandom), 8'h00};
      job.plane[plane].stride = 32'(MAX_WIDTH * 2 * $urandom_range(1, 2));
    end
    return job;
  endfunction

  int   resets;
  int   pixels;
  int   beats;
  int   checks;
  int   chroma_checks;
  int   pixel_weight;
  int   read_weight;
  job_t job;

  logic taken;

  always @(posedge clk) begin
    taken <= u_fv.accept;
  end

  initial begin
    resets        = 0;
    pixels        = 0;
    beats         = 0;
    checks        = 0;
    chroma_checks = 0;
    pixel_weight  = 50;
    read_weight   = 50;
    rst_n         = 1'b0;
    bank          = '0;
    valid         = 1'b0;
    pix           = '0;
    burst_ready   = 1'b0;
    beat_ren      = 1'b0;
    beat_plane    = 1'b0;
    tag           = 1'b0;
    width         = DIM_BITS'(MAX_WIDTH);
    job           = random_job();

    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      @(negedge clk);
      if (cycle < 2 || $urandom_range(0, 9999) == 0) begin
        rst_n        = 1'b0;
        resets       = resets + 1;
        pixel_weight = $urandom_range(20, 100);
        read_weight  = $urandom_range(20, 100);
        width        = DIM_BITS'(64 * $urandom_range(1, MAX_WIDTH / 64));
        job          = random_job();
      end else begin
        rst_n = 1'b1;
      end

      // A new frame once the last frame has ended
      if (rst_n && !u_fv.u_dut.active_r && $urandom_range(0, 3) == 0) begin
        job = random_job();
      end
      for (int b = 0; b < 2; b++) begin
        bank[b].valid   = 1'b1;
        bank[b].job     = job;
        bank[b].job.seq = u_fv.u_dut.frame_r;
      end

      // A pixel stays offered until it is taken
      if (!valid || taken) begin
        valid = $urandom_range(0, 99) < pixel_weight;
        pix   = '{y: PIX_BITS'($urandom), cb: PIX_BITS'($urandom), cr: PIX_BITS'($urandom)};
      end
      if (!rst_n) begin
        valid = 1'b0;
      end

      burst_ready = $urandom_range(0, 1) == 1;
      beat_plane = $urandom_range(0, 1) == 1;
      beat_ren = rst_n && $urandom_range(0, 99) < read_weight &&
          (beat_plane ? u_fv.u_dut.c_used_r != '0 : u_fv.u_dut.y_used_r != '0);
      tag = $urandom_range(0, 7) == 0;
    end

    $display(
        "pack sim: %0d cycles, %0d resets, %0d pixels, %0d luma beats read, %0d tagged pixels read, %0d tagged sites read",
        CYCLES, resets, pixels, beats, checks, chroma_checks);
    $finish;
  end

  always @(posedge clk) begin
    if (rst_n && u_fv.accept) begin
      pixels <= pixels + 1;
    end
    if (rst_n && u_fv.luma_read) begin
      beats <= beats + 1;
    end
    if (rst_n && u_fv.tag_read) begin
      checks <= checks + 1;
    end
    if (rst_n && u_fv.ctag_read) begin
      chroma_checks <= chroma_checks + 1;
    end
  end

endmodule
