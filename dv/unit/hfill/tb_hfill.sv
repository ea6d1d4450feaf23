// ============================================================================
// tb_hfill.sv : hole filler testbench against a reference model
// ============================================================================

module tb_hfill;

  import fdb_pkg::*;

  localparam int MAX_FRAMES = 40;
  localparam int MAX_W = 256;
  localparam int MAX_H = 10;
  localparam int MAX_PIX = MAX_W * MAX_H;
  localparam int WATCHDOG = 2000000;
  localparam int BP_PERCENT = 30;
  localparam int BACK_Q = 2000;
  localparam int FORE_Q = 9000;

  // ==========================================================================
  // Random numbers
  // ==========================================================================
  int unsigned rng_state = 32'h6A09_E667;

  function automatic int unsigned rand32();
    rng_state ^= rng_state << 13;
    rng_state ^= rng_state >> 17;
    rng_state ^= rng_state << 5;
    return rng_state;
  endfunction

  function automatic bit chance(int percent);
    return (rand32() % 100) < percent;
  endfunction

  function automatic int range(int low, int high);
    return low + int'(rand32() % (high - low + 1));
  endfunction

  // ==========================================================================
  // Clock, reset, design
  // ==========================================================================
  logic        clk;
  logic        rst_n;
  bank_t [1:0] bank;
  logic        in_valid;
  logic        src_valid;
  logic        in_ready;
  epix_t       in_pix;
  logic        out_valid;
  logic        out_ready;
  opix_t       out_pix;

  // The source presents its first pixel in the first cycle after reset.
  assign in_valid = rst_n && src_valid;

  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  fdb_hfill u_dut (
      .i_clk  (clk),
      .i_rst_n(rst_n),
      .i_bank (bank),
      .i_valid(in_valid),
      .o_ready(in_ready),
      .i_pix  (in_pix),
      .o_valid(out_valid),
      .i_ready(out_ready),
      .o_pix  (out_pix)
  );

  // ==========================================================================
  // Frames
  // ==========================================================================
  // A frame is OUT_W x OUT_H pixels (width, height). The eye view of the job
  // (view_width, view_height) is larger on output grid frames.
  typedef struct {
    int width;
    int height;
    int view_width;
    int view_height;
    int narrow;
    int bg_thr;
  } frame_t;

  frame_t frames         [MAX_FRAMES];
  epix_t  source         [MAX_FRAMES] [MAX_PIX];
  opix_t  expected       [MAX_FRAMES] [MAX_PIX];
  int     num_frames;
  int     errors = 0;
  int     checks;
  longint cycle;
  int     narrow_count;
  int     wide_count;
  int     outside_count;
  int     outside_runs;
  int     outside_above;
  int     coutside_above;

  function automatic void fail(string msg);
    $display("tb_hfill: FAIL at cycle %0d: %s", cycle, msg);
    errors++;
  endfunction

  function automatic epix_t solid(int q);
    epix_t p;
    p.outside = 1'b0;
    p.valid   = 1'b1;
    p.y       = PIX_BITS'(rand32());
    p.cb      = PIX_BITS'(rand32());
    p.cr      = PIX_BITS'(rand32());
    p.q       = QDEPTH_BITS'(q);
    return p;
  endfunction

  function automatic epix_t background();
    return solid(BACK_Q + range(-60, 60));
  endfunction

  // Row patterns: valid, invalid, random density, random runs at any place,
  // runs of N and N+1 with foreground on one side, sparse valid pixels
  task automatic make_row(int f, int t, int mode);
    int w;
    int n;
    w = frames[f].width;
    n = frames[f].narrow;
    case (mode)
      0: for (int x = 0; x < w; x++) source[f][t*w+x] = background();
      1: for (int x = 0; x < w; x++) source[f][t*w+x] = '0;
      2: begin
        int density;
        density = range(10, 90);
        for (int x = 0; x < w; x++) begin
          source[f][t*w+x] = chance(density) ? background() : '0;
        end
      end
      3: begin
        int x;
        x = 0;
        while (x < w) begin
          int len;
          bit hole;
          hole = chance(50);
          len  = chance(10) ? range(1, w) : range(1, 12);
          for (int k = 0; k < len && x < w; k++) begin
            source[f][t*w+x] = hole ? '0 : background();
            x++;
          end
        end
      end
      4: begin
        int x;
        x = range(0, 3);
        for (int k = 0; k < w; k++) begin
          source[f][t*w+k] = background();
        end
        while (x + n + 3 < w) begin
          int len;
          len = n + int'(rand32() % 2);
          for (int k = 0; k < len; k++) begin
            source[f][t*w+x+k] = '0;
          end
          if (x > 0 && chance(50)) begin
            source[f][t*w+x-1] = solid(FORE_Q + range(0, 100));
          end else if (x + len < w) begin
            source[f][t*w+x+len] = solid(FORE_Q + range(0, 100));
          end
          x += len + range(1, 6);
        end
      end
      default: begin
        for (int x = 0; x < w; x++) begin
          source[f][t*w+x] = chance(8) ? solid(range(0, 16000)) : '0;
        end
      end
    endcase
  endtask

  task automatic make_frame(int f, bit full_width, bit grid);
    frame_t fr;
    fr.width       = full_width ? MAX_W : 64 * range(1, MAX_W / 64);
    fr.height      = full_width ? MAX_H : 2 * range(1, MAX_H / 2);
    fr.view_width  = fr.width;
    fr.view_height = fr.height;
    if (grid) begin
      fr.width       = 64 * range(1, MAX_W / 64 - 1);
      fr.view_width  = fr.width + 64 * range(1, (MAX_WIDTH - fr.width) / 64);
      fr.view_height = fr.height + 2 * range(0, 1000);
    end
    fr.narrow = range(1, 4);
    case (rand32() % 4)
      0: fr.bg_thr = 0;
      1: fr.bg_thr = range(1, 200);
      2: fr.bg_thr = range(0, 20000);
      default: fr.bg_thr = (1 << QDEPTH_BITS) - 1;
    endcase
    frames[f] = fr;
    for (int t = 0; t < fr.height; t++) begin
      make_row(f, t, (t == 0 && chance(25)) ? 1 : range(0, 5));
      if (grid) begin
        add_outside(f, t, range(0, 6));
      end
    end
    model(f);
  endtask

  // Outside pixels: a whole row, margins at one or both ends, scattered
  // runs, outside pixels and holes only, and short hole runs bordered by
  // outside pixels on one or both sides. Mode 6 leaves the row as it is.
  task automatic add_outside(int f, int t, int mode);
    int    w;
    epix_t outside_pix;
    w                   = frames[f].width;
    outside_pix         = '0;
    outside_pix.outside = 1'b1;
    case (mode)
      0: for (int x = 0; x < w; x++) source[f][t*w+x] = outside_pix;
      1, 2: begin
        int left;
        int right;
        left  = range(0, w / 2);
        right = (mode == 1) ? range(0, w / 2) : 0;
        for (int x = 0; x < w; x++) begin
          if (x < left || x >= w - right) begin
            source[f][t*w+x] = outside_pix;
          end
        end
      end
      3: begin
        int x;
        x = range(0, 8);
        while (x < w) begin
          int len;
          len = range(1, 6);
          for (int k = 0; k < len && x + k < w; k++) begin
            source[f][t*w+x+k] = outside_pix;
          end
          x += len + range(1, 12);
        end
      end
      4: for (int x = 0; x < w; x++) source[f][t*w+x] = chance(50) ? outside_pix : '0;
      5: begin
        int x;
        x = range(0, 3);
        while (x + 7 < w) begin
          int len;
          int sides;
          len = range(1, 5);
          sides = range(0, 2);
          source[f][t*w+x] = (sides != 1) ? outside_pix : background();
          for (int k = 1; k <= len; k++) begin
            source[f][t*w+x+k] = '0;
          end
          source[f][t*w+x+len+1] = (sides != 0) ? outside_pix : background();
          x += len + range(2, 5);
        end
      end
      default: ;
    endcase
  endtask

  // ==========================================================================
  // Reference model
  // ==========================================================================
  int fill_y  [MAX_PIX];
  int fill_q  [MAX_PIX];
  int fill_cb [MAX_PIX];
  int fill_cr [MAX_PIX];
  bit fill_out[MAX_PIX];

  function automatic int weight_of(int distance);
    case (distance)
      1: return 256;
      2: return 128;
      3: return 85;
      default: return 64;
    endcase
  endfunction

  // Inverse-distance mean of the candidates within bg_thr of the nearest-
  // background one. Candidate k is {value a, value b, q, distance}.
  function automatic void interpolate(int count, int a[4], int b[4], int q[4], int distance[4],
                                      int bg_thr, output int out_a, output int out_b,
                                      output int out_q);
    int     qmin;
    longint sum;
    longint num_a;
    longint num_b;
    longint recip;
    qmin = q[0];
    for (int k = 1; k < count; k++) begin
      if (q[k] < qmin) begin
        qmin = q[k];
      end
    end
    sum   = 0;
    num_a = 0;
    num_b = 0;
    for (int k = 0; k < count; k++) begin
      if (longint'(q[k]) <= longint'(qmin) + longint'(bg_thr)) begin
        sum += longint'(weight_of(distance[k]));
        num_a += weight_of(distance[k]) * a[k];
        num_b += weight_of(distance[k]) * b[k];
      end
    end
    recip = ((longint'(1) << 21) + sum) / (2 * sum);
    out_a = int'((num_a * recip + (longint'(1) << 19)) >> 20);
    out_b = int'((num_b * recip + (longint'(1) << 19)) >> 20);
    out_q = qmin;
  endfunction

  function automatic epix_t at(int f, int x, int t);
    return source[f][t*frames[f].width+x];
  endfunction

  // An outside pixel is neither a hole nor a border, like a position beyond
  // the frame edge.
  function automatic bit is_hole(int f, int x, int t);
    return !at(f, x, t).valid && !at(f, x, t).outside;
  endfunction

  task automatic model(int f);
    int w;
    int h;
    int n;
    int g;
    w = frames[f].width;
    h = frames[f].height;
    n = frames[f].narrow;
    g = frames[f].bg_thr;

    // Luma
    for (int t = 0; t < h; t++) begin
      int x;
      x = 0;
      while (x < w) begin
        int a;
        int b;
        bit has_left;
        bit has_right;
        fill_out[t*w+x] = at(f, x, t).outside;
        if (at(f, x, t).outside) begin
          fill_y[t*w+x] = 0;
          fill_q[t*w+x] = 0;
          outside_count++;
          x++;
          continue;
        end
        if (at(f, x, t).valid) begin
          fill_y[t*w+x] = int'(at(f, x, t).y);
          fill_q[t*w+x] = int'(at(f, x, t).q);
          x++;
          continue;
        end
        a = x;
        b = x;
        while (b + 1 < w && is_hole(
            f, b + 1, t
        )) begin
          b++;
        end
        has_left  = a > 0 && at(f, a - 1, t).valid;
        has_right = b < w - 1 && at(f, b + 1, t).valid;
        if ((a > 0 && at(f, a - 1, t).outside) || (b < w - 1 && at(f, b + 1, t).outside)) begin
          outside_runs++;
        end
        for (int p = a; p <= b; p++) begin
          int y;
          int q;
          fill_out[t*w+p] = 1'b0;
          if (has_left && has_right && b - a + 1 <= n) begin
            int val[4];
            int unused[4];
            int dq[4];
            int distance[4];
            int count;
            int dummy;
            val[0] = int'(at(f, a - 1, t).y);
            dq[0] = int'(at(f, a - 1, t).q);
            distance[0] = p - a + 1;
            val[1] = int'(at(f, b + 1, t).y);
            dq[1] = int'(at(f, b + 1, t).q);
            distance[1] = b + 1 - p;
            count = 2;
            if (t > 0 && fill_out[(t-1)*w+p]) begin
              outside_above++;
            end
            if (t > 0 && !fill_out[(t-1)*w+p]) begin
              val[count] = fill_y[(t-1)*w+p];
              dq[count] = fill_q[(t-1)*w+p];
              distance[count] = 1;
              count++;
            end
            if (t + 1 < h && at(f, p, t + 1).valid) begin
              val[count] = int'(at(f, p, t + 1).y);
              dq[count] = int'(at(f, p, t + 1).q);
              distance[count] = 1;
              count++;
            end else if (t + 2 < h && at(f, p, t + 2).valid) begin
              val[count] = int'(at(f, p, t + 2).y);
              dq[count] = int'(at(f, p, t + 2).q);
              distance[count] = 2;
              count++;
            end
            unused = '{0, 0, 0, 0};
            interpolate(count, val, unused, dq, distance, g, y, dummy, q);
            narrow_count++;
          end else begin
            epix_t border;
            if (!has_left && !has_right) begin
              y = (t > 0) ? fill_y[(t-1)*w+p] : 0;
              q = (t > 0) ? fill_q[(t-1)*w+p] : 0;
            end else begin
              if (!has_left) begin
                border = at(f, b + 1, t);
              end else if (!has_right) begin
                border = at(f, a - 1, t);
              end else if (at(f, a - 1, t).q < at(f, b + 1, t).q) begin
                border = at(f, a - 1, t);
              end else begin
                border = at(f, b + 1, t);
              end
              y = int'(border.y);
              q = int'(border.q);
            end
            wide_count++;
          end
          fill_y[t*w+p] = y;
          fill_q[t*w+p] = q;
        end
        x = b + 1;
      end
    end

    // Chroma, at chroma resolution
    for (int i = 0; i < h / 2; i++) begin
      int t;
      int cw;
      int cn;
      int j;
      t  = 2 * i;
      cw = w / 2;
      cn = (n + 1) / 2;
      j  = 0;
      while (j < cw) begin
        int a;
        int b;
        bit has_left;
        bit has_right;
        if (at(f, 2 * j, t).outside) begin
          fill_cb[i*cw+j] = 512;
          fill_cr[i*cw+j] = 512;
          j++;
          continue;
        end
        if (at(f, 2 * j, t).valid) begin
          fill_cb[i*cw+j] = int'(at(f, 2 * j, t).cb);
          fill_cr[i*cw+j] = int'(at(f, 2 * j, t).cr);
          j++;
          continue;
        end
        a = j;
        b = j;
        while (b + 1 < cw && is_hole(
            f, 2 * (b + 1), t
        )) begin
          b++;
        end
        has_left  = a > 0 && at(f, 2 * (a - 1), t).valid;
        has_right = b < cw - 1 && at(f, 2 * (b + 1), t).valid;
        for (int p = a; p <= b; p++) begin
          int cb;
          int cr;
          if (has_left && has_right && b - a + 1 <= cn) begin
            int vb[4];
            int vr[4];
            int dq[4];
            int distance[4];
            int count;
            int dummy;
            vb[0] = int'(at(f, 2 * (a - 1), t).cb);
            vr[0] = int'(at(f, 2 * (a - 1), t).cr);
            dq[0] = int'(at(f, 2 * (a - 1), t).q);
            distance[0] = p - a + 1;
            vb[1] = int'(at(f, 2 * (b + 1), t).cb);
            vr[1] = int'(at(f, 2 * (b + 1), t).cr);
            dq[1] = int'(at(f, 2 * (b + 1), t).q);
            distance[1] = b + 1 - p;
            count = 2;
            if (i > 0 && at(f, 2 * p, t - 2).outside) begin
              coutside_above++;
            end
            if (i > 0 && !at(f, 2 * p, t - 2).outside) begin
              vb[count] = fill_cb[(i-1)*cw+p];
              vr[count] = fill_cr[(i-1)*cw+p];
              dq[count] = fill_q[(t-2)*w+2*p];
              distance[count] = 1;
              count++;
            end
            if (t + 2 < h && at(f, 2 * p, t + 2).valid) begin
              vb[count] = int'(at(f, 2 * p, t + 2).cb);
              vr[count] = int'(at(f, 2 * p, t + 2).cr);
              dq[count] = int'(at(f, 2 * p, t + 2).q);
              distance[count] = 1;
              count++;
            end
            interpolate(count, vb, vr, dq, distance, g, cb, cr, dummy);
          end else begin
            epix_t border;
            if (!has_left && !has_right) begin
              cb = (i > 0) ? fill_cb[(i-1)*cw+p] : 512;
              cr = (i > 0) ? fill_cr[(i-1)*cw+p] : 512;
            end else begin
              if (!has_left) begin
                border = at(f, 2 * (b + 1), t);
              end else if (!has_right) begin
                border = at(f, 2 * (a - 1), t);
              end else if (at(f, 2 * (a - 1), t).q < at(f, 2 * (b + 1), t).q) begin
                border = at(f, 2 * (a - 1), t);
              end else begin
                border = at(f, 2 * (b + 1), t);
              end
              cb = int'(border.cb);
              cr = int'(border.cr);
            end
          end
          fill_cb[i*cw+p] = cb;
          fill_cr[i*cw+p] = cr;
        end
        j = b + 1;
      end
    end

    for (int t = 0; t < h; t++) begin
      for (int x = 0; x < w; x++) begin
        opix_t o;
        o.y  = PIX_BITS'(fill_y[t*w+x]);
        o.cb = '0;
        o.cr = '0;
        if (t % 2 == 0 && x % 2 == 0) begin
          o.cb = PIX_BITS'(fill_cb[(t/2)*(w/2)+x/2]);
          o.cr = PIX_BITS'(fill_cr[(t/2)*(w/2)+x/2]);
        end
        expected[f][t*w+x] = o;
      end
    end
  endtask

  // ==========================================================================
  // Banks
  // ==========================================================================
  int out_frame;
  int out_index;
  int next_load;

  always @(posedge clk) begin
    if (!rst_n) begin
      bank      <= '0;
      next_load <= 0;
    end else if (next_load < num_frames && !bank[next_load%2].valid && chance(30)) begin
      bank_t bk;
      bk                = '0;
      bk.valid          = 1'b1;
      bk.job.seq        = SEQ_BITS'(next_load);
      bk.job.width      = DIM_BITS'(frames[next_load].view_width);
      bk.job.height     = DIM_BITS'(frames[next_load].view_height);
      bk.job.mesh_en    = frames[next_load].view_width != frames[next_load].width;
      bk.job.out_width  = DIM_BITS'(frames[next_load].width);
      bk.job.out_height = DIM_BITS'(frames[next_load].height);
      bk.job.narrow     = 3'(frames[next_load].narrow);
      bk.job.bg_thr     = QDEPTH_BITS'(frames[next_load].bg_thr);
      bk.job.blend_thr  = QDEPTH_BITS'(rand32());
      bk.job.expand     = 2'(rand32());
      bank[next_load%2] <= bk;
      next_load         <= next_load + 1;
    end
  end

  // ==========================================================================
  // Source and sink
  // ==========================================================================
  int     src_frame;
  int     src_index;
  int     idle_percent = 20;
  int     stall_percent = BP_PERCENT;
  longint produced;
  longint first_out;
  longint last_out;

  always @(posedge clk) begin
    if (!rst_n) begin
      src_frame <= 0;
      src_index <= 0;
      src_valid <= num_frames > 0;
      in_pix    <= source[0][0];
    end else begin
      int f;
      int i;
      f = src_frame;
      i = src_index;
      if (src_valid && in_ready) begin
        i++;
        if (i == frames[f].width * frames[f].height) begin
          i = 0;
          f++;
        end
        src_frame <= f;
        src_index <= i;
      end
      if (!src_valid || in_ready) begin
        src_valid <= f < num_frames && !chance(idle_percent);
        in_pix <= (f < num_frames) ? source[f][i] : '0;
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
                 "frame %0d x %0d t %0d: got %h expected %h (source %h)",
                 f,
                 i % frames[f].width,
                 i / frames[f].width,
                 out_pix,
                 expected[f][i],
                 source[f][i]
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
    if (!rst_n && !rst_n_r && (out_valid || in_ready)) begin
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
    repeat (20) @(posedge clk);
    if (out_valid) begin
      fail("output after the last frame");
    end
  endtask

  task automatic score(string name);
    if (errors == 0) begin
      passed++;
    end else begin
      failed++;
      $display("tb_hfill: %s failed", name);
    end
    errors = 0;
  endtask

  initial begin
    cycle          = 0;
    checks         = 0;
    narrow_count   = 0;
    wide_count     = 0;
    outside_count  = 0;
    outside_runs   = 0;
    outside_above  = 0;
    coutside_above = 0;
    rst_n          = 1'b0;
    rst_n_r        = 1'b1;
    fork
      begin
        repeat (WATCHDOG) @(posedge clk);
        $display("tb_hfill: FAIL watchdog");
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
    $display("tb_hfill: %0d pixels in %0d cycles, %.3f pixels per clock", produced,
             last_out - first_out + 1, real'(produced) / real'(last_out - first_out + 1));

    idle_percent  = 20;
    stall_percent = BP_PERCENT;
    restart(MAX_FRAMES, 1'b0, 1'b1);
    wait_frames(MAX_FRAMES);
    score("outside pixels on an output grid");

    $display("tb_hfill: %0d pixels checked, %0d narrow and %0d wide luma fills modelled", checks,
             narrow_count, wide_count);
    $display("tb_hfill: %0d outside pixels, %0d luma runs next to one", outside_count,
             outside_runs);
    $display("tb_hfill: %0d luma and %0d chroma narrow fills below an outside pixel",
             outside_above, coutside_above);
    $display("hfill: %0d passed, %0d failed", passed, failed);
    if (failed != 0) begin
      $fatal(1);
    end
    $finish;
  end

endmodule
