// ============================================================================
// tb_wr.sv : write engine testbench with an AXI4 slave model
// ============================================================================

module tb_wr;

  import fdb_pkg::*;

  localparam int MAX_FRAMES = 64;
  localparam int WATCHDOG = 200000;
  localparam int BP_PERCENT = 30;
  localparam int IDLE_PERCENT = 15;
  localparam int ERR_PERCENT = 5;
  localparam int TEST_WIDTH = (MAX_WIDTH < 512) ? MAX_WIDTH : 512;

  // ==========================================================================
  // Random numbers
  // ==========================================================================
  int unsigned rng_state = 32'h1234_5678;

  function automatic int unsigned rand32();
    rng_state ^= rng_state << 13;
    rng_state ^= rng_state >> 17;
    rng_state ^= rng_state << 5;
    return rng_state;
  endfunction

  function automatic bit chance(int percent);
    return (rand32() % 100) < percent;
  endfunction

  // Sample values are a hash of their position, so the expected planes need
  // no storage.
  function automatic logic [9:0] sample (int gen, int eye, int frame, int x, int t, int comp);
    int unsigned h;
    h = 32'h9E37_79B9 * (gen + 1) ^ (eye * 32'h85EB_CA6B) ^ (frame * 32'hC2B2_AE35);
    h ^= (x * 32'h27D4_EB2F) + (t * 32'h1656_67B1) + comp * 32'hB543_9F5D;
    h ^= h >> 15;
    h *= 32'h2C1B_3C6D;
    h ^= h >> 12;
    return h[9:0];
  endfunction

  // ==========================================================================
  // Clock, reset, design
  // ==========================================================================
  logic                                    clk;
  logic                                    rst_n = 1'b0;
  bank_t [              1:0]               bank;
  logic  [              1:0]               pix_valid;
  logic  [              1:0]               src_valid;
  logic  [              1:0]               pix_ready;
  opix_t [              1:0]               pix;
  logic                                    awvalid;
  logic                                    awready;
  logic  [   WR_ID_BITS-1:0]               awid;
  logic  [AXI_ADDR_BITS-1:0]               awaddr;
  logic  [ AXI_LEN_BITS-1:0]               awlen;
  logic  [              2:0]               awsize;
  logic  [              1:0]               awburst;
  logic                                    wvalid;
  logic                                    wready;
  logic  [AXI_DATA_BITS-1:0]               wdata;
  logic  [AXI_STRB_BITS-1:0]               wstrb;
  logic                                    wlast;
  logic                                    bvalid;
  logic                                    bready;
  logic  [              1:0]               bresp;
  logic  [              1:0][        15:0] eye_rows;
  logic  [              1:0][SEQ_BITS-1:0] eye_seq;
  logic                                    frame_done;
  logic  [     SEQ_BITS-1:0]               frame_done_seq;
  logic  [     SEQ_BITS-1:0]               next_seq;
  logic                                    frame_done_bank;
  logic  [              1:0]               bank_release;
  logic  [              1:0]               complete;
  logic                                    wr_err;
  logic                                    wr_err_bank;

  // The sources present their first pixel in the first cycle after reset.
  assign pix_valid = rst_n ? src_valid : 2'b00;

  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  fdb_wr u_dut (
      .i_clk            (clk),
      .i_rst_n          (rst_n),
      .i_bank           (bank),
      .i_bank_complete  (complete),
      .i_valid          (pix_valid),
      .o_ready          (pix_ready),
      .i_pix            (pix),
      .o_wr_awvalid     (awvalid),
      .i_wr_awready     (awready),
      .o_wr_awid        (awid),
      .o_wr_awaddr      (awaddr),
      .o_wr_awlen       (awlen),
      .o_wr_awsize      (awsize),
      .o_wr_awburst     (awburst),
      .o_wr_wvalid      (wvalid),
      .i_wr_wready      (wready),
      .o_wr_wdata       (wdata),
      .o_wr_wstrb       (wstrb),
      .o_wr_wlast       (wlast),
      .i_wr_bvalid      (bvalid),
      .o_wr_bready      (bready),
      .i_wr_bid         ('0),
      .i_wr_bresp       (bresp),
      .o_eye_rows       (eye_rows),
      .o_eye_seq        (eye_seq),
      .o_frame_done     (frame_done),
      .o_frame_done_seq (frame_done_seq),
      .o_next_seq       (next_seq),
      .i_fwd_done       (1'b1),
      .o_frame_done_bank(frame_done_bank),
      .o_bank_release   (bank_release),
      .o_wr_err         (wr_err),
      .o_wr_err_bank    (wr_err_bank)
  );

  // ==========================================================================
  // Frame list and expected memory
  // ==========================================================================
  // The planes are OUT_W x OUT_H (width, height); the eye view of the job
  // (view_width, view_height) may be larger and must not be used.
  typedef struct {
    int                       width;
    int                       height;
    int                       view_width;
    int                       view_height;
    logic [AXI_ADDR_BITS-1:0] base[4];
    int                       stride[4];
  } frame_t;

  typedef struct {
    int eye;
    int frame;
    int row;
  } owner_t;

  frame_t                     frames                      [MAX_FRAMES];
  int                         gen = 0;
  int                         num_frames;
  int                         idle_percent = IDLE_PERCENT;
  bit                         freeze_mode;
  int                         all_stalled;
  logic   [AXI_DATA_BITS-1:0] expected                    [logic        [AXI_ADDR_BITS-1:0]];
  owner_t                     owner                       [logic        [AXI_ADDR_BITS-1:0]];
  bit                         written                     [logic        [AXI_ADDR_BITS-1:0]];
  int                         row_beats                   [int];
  int                         row_acked                   [int];
  int                         errors = 0;
  int                         checks;

  function automatic int row_key(int eye, int frame, int row);
    return (eye * MAX_FRAMES + frame) * 4096 + row;
  endfunction

  task automatic add_frame(int f, int width, int height);
    frame_t fr;
    fr.width       = width;
    fr.height      = height;
    fr.view_width  = width;
    fr.view_height = height;
    for (int p = 0; p < 4; p++) begin
      fr.base[p]   = (AXI_ADDR_BITS'(gen * MAX_FRAMES + f) << 24) | (AXI_ADDR_BITS'(p) << 22)
                   | AXI_ADDR_BITS'(int'(rand32() % 64) << 8);
      fr.stride[p] = (2 * width + 255) / 256 * 256 + 256 * int'(rand32() % 3);
    end
    frames[f] = fr;

    for (int e = 0; e < 2; e++) begin
      for (int t = 0; t < height; t++) begin
        for (int k = 0; k < width / 16; k++) begin
          logic [AXI_DATA_BITS-1:0] beat;
          logic [AXI_ADDR_BITS-1:0] addr;
          for (int i = 0; i < 16; i++) begin
            beat[16*i+:16] = 16'(sample (gen, e, f, 16 * k + i, t, 0));
          end
          addr = fr.base[2*e] + AXI_ADDR_BITS'(t * fr.stride[2*e] + 32 * k);
          expected[addr] = beat;
          owner[addr] = '{eye: e, frame: f, row: t};
          if (t % 2 == 0) begin
            for (int i = 0; i < 8; i++) begin
              beat[32*i+:16]    = 16'(sample(gen, e, f, 16 * k + 2 * i, t, 1));
              beat[32*i+16+:16] = 16'(sample(gen, e, f, 16 * k + 2 * i, t, 2));
            end
            addr = fr.base[2*e+1] + AXI_ADDR_BITS'(int'(t / 2 * fr.stride[2*e+1] + 32 * k));
            expected[addr] = beat;
            owner[addr] = '{eye: e, frame: f, row: t};
          end
        end
        row_beats[row_key(e, f, t)] = (t % 2 == 0) ? width / 8 : width / 16;
        row_acked[row_key(e, f, t)] = 0;
      end
    end
  endtask

  task automatic clear_expected();
    expected.delete();
    owner.delete();
    written.delete();
    row_beats.delete();
    row_acked.delete();
  endtask

  // ==========================================================================
  // Banks, as the transform generator would fill them
  // ==========================================================================
  // A bank is valid for the packers from its load and complete some cycles
  // later. With late completion on, one bank in four completes up to 3,500
  // cycles after its load, so that short frames finish before it.
  int next_load;
  int load_delay;
  int complete_delay[2];
  bit complete_late;

  always @(posedge clk) begin
    if (!rst_n) begin
      bank           <= '0;
      complete       <= '0;
      complete_delay <= '{0, 0};
      next_load      <= 0;
      load_delay     <= 0;
    end else begin
      for (int b = 0; b < 2; b++) begin
        if (bank_release[b]) begin
          bank[b].valid <= 1'b0;
          complete[b]   <= 1'b0;
        end else if (bank[b].valid && !complete[b]) begin
          if (complete_delay[b] == 0) begin
            complete[b] <= 1'b1;
          end else begin
            complete_delay[b] <= complete_delay[b] - 1;
          end
        end
      end
      if (load_delay > 0) begin
        load_delay <= load_delay - 1;
      end else if (next_load < num_frames && !bank[next_load%2].valid) begin
        bank_t bk;
        bk                = '0;
        bk.valid          = 1'b1;
        bk.job.seq        = SEQ_BITS'(next_load);
        bk.job.width      = DIM_BITS'(frames[next_load].view_width);
        bk.job.height     = DIM_BITS'(frames[next_load].view_height);
        bk.job.mesh_en    = frames[next_load].view_width != frames[next_load].width;
        bk.job.out_width  = DIM_BITS'(frames[next_load].width);
        bk.job.out_height = DIM_BITS'(frames[next_load].height);
        for (int p = 0; p < 4; p++) begin
          bk.job.plane[int'(PLANE_E0_Y)+p].addr   = frames[next_load].base[p];
          bk.job.plane[int'(PLANE_E0_Y)+p].stride = frames[next_load].stride[p];
        end
        bank[next_load%2] <= bk;
        complete_delay[next_load%2] <= (complete_late && (rand32() % 4 == 0)) ?
            int'(rand32() % 3500) : int'(rand32() % 16);
        next_load <= next_load + 1;
        load_delay <= int'(rand32() % 8);
      end
    end
  end

  // Cycles in which both eyes have finished the oldest frame and its bank is
  // not yet complete
  int held_cycles;

  always @(posedge clk) begin
    if (rst_n && (u_dut.eye_frames_r[0] != u_dut.done_seq_r)
        && (u_dut.eye_frames_r[1] != u_dut.done_seq_r) && !complete[u_dut.done_seq_r[0]]) begin
      held_cycles <= held_cycles + 1;
    end
  end

  // ==========================================================================
  // Pixel sources
  // ==========================================================================
  int src_frame[2];
  int src_x[2];
  int src_t[2];
  longint accepted[2];
  longint first_accept[2];
  longint last_accept[2];
  longint cycle;

  function automatic opix_t make_pix(int e, int f, int x, int t);
    opix_t p;
    p.y  = sample (gen, e, f, x, t, 0);
    p.cb = sample (gen, e, f, x, t, 1);
    p.cr = sample (gen, e, f, x, t, 2);
    return p;
  endfunction

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (!rst_n) begin
      for (int e = 0; e < 2; e++) begin
        src_frame[e] <= 0;
        src_x[e]     <= 0;
        src_t[e]     <= 0;
        src_valid[e] <= num_frames > 0;
        pix[e]       <= make_pix(e, 0, 0, 0);
      end
    end else begin
      for (int e = 0; e < 2; e++) begin
        int f;
        int x;
        int t;
        f = src_frame[e];
        x = src_x[e];
        t = src_t[e];
        if (src_valid[e] && pix_ready[e]) begin
          accepted[e]++;
          if (first_accept[e] < 0) begin
            first_accept[e] = cycle;
          end
          last_accept[e] = cycle;
          x++;
          if (x == frames[f].width) begin
            x = 0;
            t++;
            if (t == frames[f].height) begin
              t = 0;
              f++;
            end
          end
          src_frame[e] <= f;
          src_x[e]     <= x;
          src_t[e]     <= t;
        end
        if (!src_valid[e] || pix_ready[e]) begin
          if (f < num_frames && !chance(idle_percent)) begin
            src_valid[e] <= 1'b1;
            pix[e]       <= make_pix(e, f, x, t);
          end else begin
            src_valid[e] <= 1'b0;
            pix[e]       <= opix_t'(rand32());
          end
        end
      end
    end
  end

  // ==========================================================================
  // AXI4 slave model
  // ==========================================================================
  typedef struct {
    logic [AXI_ADDR_BITS-1:0] addr;
    int                       len;
  } aw_t;

  aw_t                    aw_q       [$];
  logic [AXI_DATA_BITS:0] w_q        [$];
  aw_t                    b_q        [$];
  aw_t                    b_burst;
  int                     err_sent   [2];
  int                     err_seen   [2];
  int                     bursts = 0;

  function automatic void fail(string msg);
    $display("tb_wr: FAIL at cycle %0d: %s", cycle, msg);
    errors++;
  endfunction

  // Takes a burst once its address and all its beats have arrived
  task automatic complete_bursts();
    while (aw_q.size() > 0 && w_q.size() > aw_q[0].len) begin
      aw_t aw;
      aw = aw_q.pop_front();
      for (int k = 0; k <= aw.len; k++) begin
        logic [  AXI_DATA_BITS:0] beat;
        logic [AXI_ADDR_BITS-1:0] addr;
        beat = w_q.pop_front();
        addr = aw.addr + AXI_ADDR_BITS'(32 * k);
        checks++;
        if (beat[AXI_DATA_BITS] != (k == aw.len)) begin
          fail($sformatf("WLAST wrong on beat %0d of burst at %h", k, aw.addr));
        end
        if (!expected.exists(addr)) begin
          fail($sformatf("write outside the eye planes at %h", addr));
        end else if (written.exists(addr)) begin
          fail($sformatf("beat at %h written twice", addr));
        end else begin
          written[addr] = 1'b1;
          if (beat[AXI_DATA_BITS-1:0] !== expected[addr]) begin
            fail($sformatf(
                 "data at %h: got %h expected %h", addr, beat[AXI_DATA_BITS-1:0], expected[addr]));
          end
        end
      end
      b_q.push_back(aw);
      bursts++;
    end
  endtask

  // Freeze windows of 512 cycles: responses are withheld in cycles 0 to 319
  // and AW and W are refused in cycles 192 to 319. The engine writes in
  // clumps with idle gaps, so the response freeze starts early enough for
  // responses to be due when the address and data channels stop.
  logic b_frozen;
  logic aw_frozen;

  assign b_frozen  = freeze_mode && (cycle % 512 < 320);
  assign aw_frozen = freeze_mode && (cycle % 512 >= 192) && (cycle % 512 < 320);

  always @(posedge clk) begin
    if (!rst_n) begin
      awready <= 1'b0;
      wready  <= 1'b0;
      bvalid  <= 1'b0;
      bresp   <= AXI_RESP_OKAY;
      aw_q.delete();
      w_q.delete();
      b_q.delete();
    end else begin
      if (awvalid && awready) begin
        checks++;
        if (awid != '0 || awsize != AXI_SIZE_32B || awburst != AXI_BURST_INCR) begin
          fail("AW attributes wrong");
        end
        if ((awaddr[7:0] + 32 * (awlen + 1)) > 256) begin
          fail($sformatf("burst at %h crosses 256 bytes", awaddr));
        end
        if (awlen != 3 && awlen != 7) begin
          fail($sformatf("burst length %0d", awlen + 1));
        end
        aw_q.push_back('{addr: awaddr, len: int'(awlen)});
      end
      if (wvalid && wready) begin
        if (wstrb != '1) begin
          fail("WSTRB not all ones");
        end
        w_q.push_back({wlast, wdata});
      end
      complete_bursts();

      // AW and W waiting while a due response is withheld
      if (awvalid && !awready && wvalid && !wready && b_q.size() > 0 && !bvalid) begin
        all_stalled++;
      end

      if ((!bvalid || bready) && b_q.size() > 0 && !b_frozen && !chance(BP_PERCENT)) begin
        aw_t    a;
        owner_t o;
        a = b_q.pop_front();
        o = owner[a.addr];
        bvalid  <= 1'b1;
        b_burst <= a;
        if (chance(ERR_PERCENT)) begin
          bresp <= AXI_RESP_SLVERR;
          err_sent[o.frame%2]++;
        end else begin
          bresp <= AXI_RESP_OKAY;
        end
      end else if (bvalid && bready) begin
        bvalid <= 1'b0;
      end
      awready <= !aw_frozen && !chance(BP_PERCENT);
      wready  <= !aw_frozen && !chance(BP_PERCENT);
    end
  end

  // Beats of each row acknowledged so far, counted when the response transfers
  always @(posedge clk) begin
    if (rst_n && bvalid && bready) begin
      owner_t o;
      o = owner[b_burst.addr];
      row_acked[row_key(o.eye, o.frame, o.row)] += b_burst.len + 1;
    end
  end

  // ==========================================================================
  // Row counters, frame done and errors
  // ==========================================================================
  logic [1:0][        15:0] rows_prev;
  logic [1:0][SEQ_BITS-1:0] seq_prev;
  int                       done_count;
  int                       row_updates;
  int                       err_total;
  logic                     rst_n_r;

  always @(posedge clk) begin
    rst_n_r <= rst_n;
    if (!rst_n) begin
      for (int e = 0; e < 2; e++) begin
        rows_prev[e] <= 16'd0;
        seq_prev[e]  <= '1;
        if (!rst_n_r && (eye_rows[e] != 16'd0 || eye_seq[e] != '1)) begin
          fail("row counter not at its reset value");
        end
      end
      done_count <= 0;
      err_seen   <= '{0, 0};
    end else begin
      for (int e = 0; e < 2; e++) begin
        if (eye_rows[e] != rows_prev[e] || eye_seq[e] != seq_prev[e]) begin
          int f;
          int r;
          row_updates++;
          f = int'(eye_seq[e]);
          r = int'(eye_rows[e]);
          checks++;
          if (eye_seq[e] == seq_prev[e]) begin
            if (r != int'(rows_prev[e]) + 1) begin
              fail($sformatf("eye %0d rows jumped %0d -> %0d", e, rows_prev[e], r));
            end
          end else if (eye_seq[e] != seq_prev[e] + 1'b1 || r != 1) begin
            fail($sformatf("eye %0d moved to seq %0d rows %0d", e, f, r));
          end else if (f > 0 && rows_prev[e] != 16'(frames[f-1].height)) begin
            fail($sformatf("eye %0d left frame %0d after %0d rows", e, f - 1, rows_prev[e]));
          end
          if (row_acked[row_key(e, f, r-1)] != row_beats[row_key(e, f, r-1)]) begin
            fail($sformatf("eye %0d row %0d of frame %0d counted before its responses", e, r - 1, f
                 ));
          end
          rows_prev[e] <= eye_rows[e];
          seq_prev[e]  <= eye_seq[e];
        end
      end

      if (frame_done) begin
        int f;
        f = int'(frame_done_seq);
        checks++;
        if (f != done_count) begin
          fail($sformatf("frame done for seq %0d, expected %0d", f, done_count));
        end
        if (frame_done_bank != frame_done_seq[0] || bank_release != (2'b01 << f % 2)) begin
          fail("frame done bank or release wrong");
        end
        if (!complete[f%2]) begin
          fail($sformatf("frame done for seq %0d before its bank was complete", f));
        end
        for (int e = 0; e < 2; e++) begin
          for (int t = 0; t < frames[f].height; t++) begin
            if (row_acked[row_key(e, f, t)] != row_beats[row_key(e, f, t)]) begin
              fail($sformatf("frame %0d done before eye %0d row %0d completed", f, e, t));
            end
          end
        end
        done_count <= done_count + 1;
      end else if (bank_release != 2'b00) begin
        fail("bank released without frame done");
      end

      if (wr_err) begin
        err_seen[wr_err_bank]++;
        err_total++;
      end
    end
  end

  // ==========================================================================
  // Reset behaviour
  // ==========================================================================
  always @(posedge clk) begin
    if (!rst_n && (awvalid || wvalid || bready)) begin
      fail("AXI valid or ready high in a reset cycle");
    end
    if (!rst_n && !rst_n_r && pix_ready != 2'b00) begin
      fail("pixel ready high during reset");
    end
  end

  // ==========================================================================
  // Sequence
  // ==========================================================================
  // With grid set, each frame writes an output grid narrower and shorter
  // than its eye view, down to 64 pixels by two rows.
  task automatic restart(int count, int width_max, int height_max, bit fixed_width,
                         bit grid = 1'b0);
    rst_n <= 1'b0;
    repeat (3) @(posedge clk);
    gen++;
    num_frames = count;
    clear_expected();
    for (int f = 0; f < count; f++) begin
      if (grid) begin
        int out_width;
        int out_height;
        out_width  = 64 * (1 + int'(rand32() % (width_max / 64 - 1)));
        out_height = (rand32() % 4 == 0) ? 2 : 2 * (1 + int'(rand32() % (height_max / 2)));
        add_frame(f, out_width, out_height);
        frames[f].view_width  = out_width + 64 * (1 + int'(rand32() % ((MAX_WIDTH - out_width) / 64)));
        frames[f].view_height = out_height + 2 * int'(rand32() % 1000);
      end else begin
        add_frame(f, fixed_width ? width_max : 64 * (1 + int'(rand32() % (width_max / 64))),
                  2 * (1 + int'(rand32() % (height_max / 2))));
      end
    end
    for (int e = 0; e < 2; e++) begin
      accepted[e]     = 0;
      first_accept[e] = -1;
      last_accept[e]  = 0;
    end
    err_sent = '{0, 0};
    @(posedge clk);
    rst_n <= 1'b1;
  endtask

  task automatic wait_done(int count);
    while (done_count < count) begin
      @(posedge clk);
    end
    repeat (4) @(posedge clk);
  endtask

  task automatic check_all_written();
    for (int e = 0; e < 2; e++) begin
      if (int'(eye_seq[e]) != num_frames - 1 || int'(eye_rows[e]) != frames[num_frames-1].height)
      begin
        fail($sformatf("eye %0d ends at seq %0d rows %0d", e, eye_seq[e], eye_rows[e]));
      end
    end
    foreach (expected[a]) begin
      if (!written.exists(a)) begin
        fail($sformatf("beat at %h never written", a));
      end
    end
    for (int b = 0; b < 2; b++) begin
      if (err_seen[b] != err_sent[b]) begin
        fail($sformatf(
             "bank %0d: %0d error responses, %0d error pulses", b, err_sent[b], err_seen[b]));
      end
    end
  endtask

  int passed = 0;
  int failed = 0;

  task automatic score(string name);
    if (errors == 0) begin
      passed++;
    end else begin
      failed++;
      $display("tb_wr: %s failed", name);
    end
    errors = 0;
  endtask

  initial begin
    cycle       = 0;
    checks      = 0;
    rst_n_r     = 1'b1;
    row_updates = 0;
    err_total   = 0;
    all_stalled = 0;
    freeze_mode = 1'b0;
    fork
      begin
        repeat (WATCHDOG * 10) @(posedge clk);
        $display("tb_wr: FAIL watchdog");
        $fatal(1);
      end
    join_none

    // Random frames with input gaps, some banks completing late
    held_cycles   = 0;
    complete_late = 1'b1;
    restart(30, TEST_WIDTH, 8, 1'b0);
    wait_done(30);
    check_all_written();
    if (held_cycles == 0) begin
      fail("frame done never waited for a complete bank");
    end
    complete_late = 1'b0;
    score("random frames");
    $display("tb_wr: %0d cycles with a finished frame waiting for its complete bank", held_cycles);

    // Reset in the middle of a frame, then a fresh sequence
    restart(6, TEST_WIDTH, 8, 1'b0);
    repeat (700 + rand32() % 400) @(posedge clk);
    if (done_count == 6) begin
      fail("mid-frame reset came too late");
    end
    restart(8, TEST_WIDTH, 8, 1'b0);
    wait_done(8);
    check_all_written();
    score("reset in mid-frame");

    // Throughput with no input gaps
    idle_percent = 0;
    restart(4, TEST_WIDTH, 16, 1'b1);
    wait_done(4);
    check_all_written();
    score("full rate");
    for (int e = 0; e < 2; e++) begin
      $display("tb_wr: eye %0d %0d pixels in %0d cycles, %.3f pixels per clock", e, accepted[e],
               last_accept[e] - first_accept[e] + 1,
               real'(accepted[e]) / real'(last_accept[e] - first_accept[e] + 1));
    end

    // Channels frozen together, so that bursts queue up on every channel
    freeze_mode = 1'b1;
    restart(2, TEST_WIDTH, 16, 1'b1);
    wait_done(2);
    check_all_written();
    if (all_stalled == 0) begin
      fail("AW, W and B never stalled together");
    end
    score("frozen channels");
    $display("tb_wr: %0d cycles with AW, W and B stalled together", all_stalled);

    // Output grid smaller than the eye view
    freeze_mode  = 1'b0;
    idle_percent = IDLE_PERCENT;
    restart(20, TEST_WIDTH, 8, 1'b0, 1'b1);
    wait_done(20);
    check_all_written();
    score("output grid");

    $display("tb_wr: %0d bursts, %0d error responses, %0d row counter updates, %0d checks", bursts,
             err_total, row_updates, checks);
    $display("wr: %0d passed, %0d failed", passed, failed);
    if (failed != 0) begin
      $fatal(1);
    end
    $finish;
  end

endmodule
