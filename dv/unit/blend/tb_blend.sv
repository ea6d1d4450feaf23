// ============================================================================
// tb_blend.sv : blender testbench against a reference model
// ============================================================================

module tb_blend;

  import fdb_pkg::*;

  localparam int EYE = 1;
  localparam int MAX_FRAMES = 40;
  localparam int MAX_W = 256;
  localparam int MAX_H = 8;
  localparam int MAX_PIX = MAX_W * MAX_H;
  localparam int WATCHDOG = 2000000;
  localparam int BP_PERCENT = 30;

  // ==========================================================================
  // Random numbers
  // ==========================================================================
  int unsigned rng_state = 32'h2545_F491;

  function automatic int unsigned rand32();
    rng_state ^= rng_state << 13;
    rng_state ^= rng_state >> 17;
    rng_state ^= rng_state << 5;
    return rng_state;
  endfunction

  function automatic bit chance(int percent);
    return (rand32() % 100) < percent;
  endfunction

  // ==========================================================================
  // Clock, reset, design
  // ==========================================================================
  logic        clk;
  logic        rst_n;
  bank_t [1:0] bank;
  logic  [1:0] in_valid;
  logic  [1:0] src_valid;
  logic  [1:0] in_ready;
  epix_t [1:0] in_pix;
  logic        out_valid;
  logic        out_ready;
  epix_t       out_pix;

  // The sources present their first pixel in the first cycle after reset.
  assign in_valid = rst_n ? src_valid : 2'b00;

  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  fdb_blend #(
      .EYE(EYE)
  ) u_dut (
      .i_clk      (clk),
      .i_rst_n    (rst_n),
      .i_bank     (bank),
      .i_pix_valid(in_valid),
      .o_pix_ready(in_ready),
      .i_pix      (in_pix),
      .o_valid    (out_valid),
      .i_ready    (out_ready),
      .o_pix      (out_pix)
  );

  // ==========================================================================
  // Frames and reference model
  // ==========================================================================
  // A frame is OUT_W x OUT_H pixels (width, height). The eye view of the job
  // (view_width, view_height) is larger on output grid frames.
  typedef struct {
    int                     width;
    int                     height;
    int                     view_width;
    int                     view_height;
    logic [WEIGHT_BITS-1:0] weight;
    logic [QDEPTH_BITS-1:0] thr;
    logic [1:0]             expand;
    logic [1:0]             dir_left;
  } frame_t;

  frame_t frames     [MAX_FRAMES];
  epix_t  source     [MAX_FRAMES] [      2] [MAX_PIX];
  epix_t  expected   [MAX_FRAMES] [MAX_PIX];
  int     num_frames;
  int     errors = 0;
  int     checks;
  longint cycle;

  function automatic void fail(string msg);
    $display("tb_blend: FAIL at cycle %0d: %s", cycle, msg);
    errors++;
  endfunction

  function automatic epix_t random_pix(int q_base);
    epix_t p;
    p.outside = 1'b0;
    p.valid   = 1'b1;
    p.y       = PIX_BITS'(rand32());
    p.cb      = PIX_BITS'(rand32());
    p.cr      = PIX_BITS'(rand32());
    p.q       = QDEPTH_BITS'(q_base + int'(rand32() % 256));
    return p;
  endfunction

  task automatic make_frame(int f, bit full_width, bit grid);
    frame_t fr;
    int     q_base;
    fr.width       = full_width ? MAX_W : 64 * (1 + int'(rand32() % (MAX_W / 64)));
    fr.height      = full_width ? MAX_H : 2 * (1 + int'(rand32() % (MAX_H / 2)));
    fr.view_width  = fr.width;
    fr.view_height = fr.height;
    if (grid) begin
      fr.width       = 64 * (1 + int'(rand32() % (MAX_W / 64 - 1)));
      fr.view_width  = fr.width + 64 * (1 + int'(rand32() % ((MAX_WIDTH - fr.width) / 64)));
      fr.view_height = fr.height + 2 * int'(rand32() % 1000);
    end
    case (rand32() % 4)
      0: fr.weight = 11'd0;
      1: fr.weight = 11'd512;
      2: fr.weight = 11'd1024;
      default: fr.weight = WEIGHT_BITS'(rand32() % 1025);
    endcase
    fr.thr      = chance(20) ? QDEPTH_BITS'(rand32()) : QDEPTH_BITS'(rand32() % 200);
    fr.expand   = 2'(rand32());
    fr.dir_left = 2'(rand32());
    frames[f]   = fr;
    q_base      = int'(rand32() % (1 << 23));

    for (int r = 0; r < 2; r++) begin
      for (int t = 0; t < fr.height; t++) begin
        int mode;
        int density;
        mode = int'(rand32() % 6);
        density = (mode == 0) ? 0 : (mode == 1) ? 100 : (mode == 2) ? 10 : (mode == 3) ? 50 : 85;
        for (int x = 0; x < fr.width; x++) begin
          int i;
          i = t * fr.width + x;
          if (mode == 5) begin
            // Runs of random length, holes at both edges included
            if (x == 0 || chance(15)) begin
              density = chance(50) ? 0 : 100;
            end
          end
          source[f][r][i] = chance(density) ? random_pix(q_base) : '0;
        end
      end
    end

    if (grid) begin
      add_outside(f);
    end

    for (int t = 0; t < fr.height; t++) begin
      for (int x = 0; x < fr.width; x++) begin
        expected[f][t*fr.width+x] = model(f, x, t);
      end
    end
  endtask

  // Outside pixels, the same in both references: rows entirely outside,
  // lens-like margins at both ends, scattered runs of outside pixels, and
  // rows that hold only outside pixels and holes.
  task automatic add_outside(int f);
    int    w;
    epix_t outside_pix;
    w                   = frames[f].width;
    outside_pix         = '0;
    outside_pix.outside = 1'b1;
    for (int t = 0; t < frames[f].height; t++) begin
      int mode;
      int left;
      int right;
      mode  = int'(rand32() % 6);
      left  = int'(rand32() % (w / 2));
      right = int'(rand32() % (w / 2));
      for (int x = 0; x < w; x++) begin
        bit outside;
        int i;
        i = t * w + x;
        case (mode)
          0: outside = 1'b1;
          1: outside = (x < left) || (x >= w - right);
          2: outside = (x < left);
          3: outside = chance(20);
          4: outside = chance(60);
          default: begin
            outside = chance(50);
            if (!outside) begin
              source[f][0][i] = '0;
              source[f][1][i] = '0;
            end
          end
        endcase
        if (outside) begin
          source[f][0][i] = outside_pix;
          source[f][1][i] = outside_pix;
        end
      end
    end
  endtask

  // Outside pixels, like positions beyond the row, are no holes.
  function automatic bit is_hole(int f, int r, int x, int t);
    epix_t p;
    if (x < 0 || x >= frames[f].width) begin
      return 1'b0;
    end
    p = source[f][r][t*frames[f].width+x];
    return !p.valid && !p.outside;
  endfunction

  function automatic epix_t model(int f, int x, int t);
    epix_t p[2];
    bit    v[2];
    bit    c[2];
    int    w0;
    int    w1;
    w0 = int'(frames[f].weight);
    w1 = 1024 - w0;
    if (source[f][0][t*frames[f].width+x].outside) begin
      epix_t o;
      o         = '0;
      o.outside = 1'b1;
      return o;
    end
    for (int r = 0; r < 2; r++) begin
      bit xh;
      p[r] = source[f][r][t*frames[f].width+x];
      xh   = 1'b0;
      for (int k = 0; k <= int'(frames[f].expand); k++) begin
        xh |= is_hole(f, r, frames[f].dir_left[r] ? x + k : x - k, t);
      end
      v[r] = !xh;
    end
    if (w0 == 1024 && p[0].valid) begin
      return p[0];
    end
    if (w1 == 1024 && p[1].valid) begin
      return p[1];
    end
    if (v[0] || v[1]) begin
      c = v;
    end else begin
      c[0] = p[0].valid;
      c[1] = p[1].valid;
    end
    if (c[0] && c[1]) begin
      longint d;
      epix_t  b;
      d = longint'(p[0].q) - longint'(p[1].q);
      if (d > longint'(frames[f].thr) || -d > longint'(frames[f].thr)) begin
        return (d > 0) ? p[0] : p[1];
      end
      b.outside = 1'b0;
      b.valid = 1'b1;
      b.y = PIX_BITS'((w0 * int'(p[0].y) + w1 * int'(p[1].y) + 512) >> 10);
      b.cb = PIX_BITS'((w0 * int'(p[0].cb) + w1 * int'(p[1].cb) + 512) >> 10);
      b.cr = PIX_BITS'((w0 * int'(p[0].cr) + w1 * int'(p[1].cr) + 512) >> 10);
      b.q = QDEPTH_BITS'((longint'(w0) * p[0].q + longint'(w1) * p[1].q + 512) >> 10);
      return b;
    end
    if (c[0]) begin
      return p[0];
    end
    if (c[1]) begin
      return p[1];
    end
    return '0;
  endfunction

  // ==========================================================================
  // Banks
  // ==========================================================================
  int next_load;
  int out_frame;
  int out_index;

  always @(posedge clk) begin
    if (!rst_n) begin
      bank      <= '0;
      next_load <= 0;
    end else if (next_load < num_frames && !bank[next_load%2].valid && chance(20)) begin
      bank_t bk;
      bk                    = '0;
      bk.valid              = 1'b1;
      bk.job.seq            = SEQ_BITS'(next_load);
      bk.job.width          = DIM_BITS'(frames[next_load].view_width);
      bk.job.height         = DIM_BITS'(frames[next_load].view_height);
      bk.job.mesh_en        = frames[next_load].view_width != frames[next_load].width;
      bk.job.out_width      = DIM_BITS'(frames[next_load].width);
      bk.job.out_height     = DIM_BITS'(frames[next_load].height);
      bk.job.blend_thr      = frames[next_load].thr;
      bk.job.expand         = frames[next_load].expand;
      bk.weight[EYE]        = frames[next_load].weight;
      bk.weight[1-EYE]      = WEIGHT_BITS'(rand32());
      bk.dir_left           = 4'(rand32());
      bk.dir_left[2*EYE+:2] = frames[next_load].dir_left;
      bank[next_load%2] <= bk;
      next_load         <= next_load + 1;
    end
  end

  // ==========================================================================
  // Sources and sink
  // ==========================================================================
  int     src_frame                  [2];
  int     src_index                  [2];
  int     idle_percent = 20;
  int     stall_percent = BP_PERCENT;
  longint produced;
  longint first_out;
  longint last_out;

  always @(posedge clk) begin
    if (!rst_n) begin
      for (int r = 0; r < 2; r++) begin
        src_frame[r] <= 0;
        src_index[r] <= 0;
        src_valid[r] <= num_frames > 0;
        in_pix[r]    <= source[0][r][0];
      end
    end else begin
      for (int r = 0; r < 2; r++) begin
        int f;
        int i;
        f = src_frame[r];
        i = src_index[r];
        if (src_valid[r] && in_ready[r]) begin
          i++;
          if (i == frames[f].width * frames[f].height) begin
            i = 0;
            f++;
          end
          src_frame[r] <= f;
          src_index[r] <= i;
        end
        if (!src_valid[r] || in_ready[r]) begin
          src_valid[r] <= f < num_frames && !chance(idle_percent);
          in_pix[r] <= (f < num_frames) ? source[f][r][i] : '0;
        end
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      out_frame <= 0;
      out_index <= 0;
      out_ready <= 1'b0;
    end else begin
      out_ready <= !chance(stall_percent);
      if (out_valid && out_ready) begin
        int f;
        int i;
        f = out_frame;
        i = out_index;
        checks++;
        produced++;
        if (first_out < 0) begin
          first_out = cycle;
        end
        last_out = cycle;
        if (f >= num_frames) begin
          fail("output beyond the last frame");
        end else begin
          if (out_pix !== expected[f][i]) begin
            fail($sformatf(
                 "frame %0d x %0d t %0d: got %h expected %h",
                 f,
                 i % frames[f].width,
                 i / frames[f].width,
                 out_pix,
                 expected[f][i]
                 ));
          end
          i++;
          if (i == frames[f].width * frames[f].height) begin
            bank[f%2].valid <= 1'b0;
            i = 0;
            f++;
          end
        end
        out_frame <= f;
        out_index <= i;
      end
    end
  end

  logic rst_n_r;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (!rst_n && !rst_n_r && (out_valid || in_ready != 2'b00)) begin
      fail("valid or ready high during reset");
    end
    rst_n_r <= rst_n;
  end

  // ==========================================================================
  // Sequence
  // ==========================================================================
  int passed = 0;
  int failed = 0;

  task automatic restart(int count, bit full_width, bit grid = 1'b0);
    rst_n <= 1'b0;
    repeat (3) @(posedge clk);
    num_frames = count;
    for (int f = 0; f < count; f++) begin
      make_frame(f, full_width, grid);
    end
    produced  = 0;
    first_out = -1;
    last_out  = 0;
    @(posedge clk);
    rst_n <= 1'b1;
  endtask

  task automatic wait_frames(int count);
    while (out_frame < count) begin
      @(posedge clk);
    end
    repeat (10) @(posedge clk);
    if (out_valid) begin
      fail("output after the last frame");
    end
  endtask

  task automatic score(string name);
    if (errors == 0) begin
      passed++;
    end else begin
      failed++;
      $display("tb_blend: %s failed", name);
    end
    errors = 0;
  endtask

  initial begin
    cycle   = 0;
    checks  = 0;
    rst_n   = 1'b0;
    rst_n_r = 1'b1;
    fork
      begin
        repeat (WATCHDOG) @(posedge clk);
        $display("tb_blend: FAIL watchdog");
        $fatal(1);
      end
    join_none

    restart(MAX_FRAMES, 1'b0);
    wait_frames(MAX_FRAMES);
    score("random frames");

    restart(6, 1'b0);
    repeat (1500 + rand32() % 1000) @(posedge clk);
    if (out_frame >= 6) begin
      fail("mid-frame reset came too late");
    end
    restart(10, 1'b0);
    wait_frames(10);
    score("reset in mid-frame");

    idle_percent  = 0;
    stall_percent = 0;
    restart(4, 1'b1);
    wait_frames(4);
    score("full rate");
    $display("tb_blend: %0d pixels in %0d cycles, %.3f pixels per clock", produced,
             last_out - first_out + 1, real'(produced) / real'(last_out - first_out + 1));

    idle_percent  = 20;
    stall_percent = BP_PERCENT;
    restart(MAX_FRAMES, 1'b0, 1'b1);
    wait_frames(MAX_FRAMES);
    score("outside pixels on an output grid");

    $display("tb_blend: %0d pixels checked", checks);
    $display("blend: %0d passed, %0d failed", passed, failed);
    if (failed != 0) begin
      $fatal(1);
    end
    $finish;
  end

endmodule
