// ============================================================================
// tb_mesh.sv : mesh unit testbench with read engine and warper models
// ============================================================================

module tb_mesh;

  import fdb_pkg::*;
  import tb_mesh_ref_pkg::*;

  localparam int EYE = 1;
  localparam int STALL_LIMIT = 20000;
  localparam int RELEASE_MIN = 16;
  localparam int IDLE_LIMIT = 32;
  localparam int MAX_MESSAGES = 12;
  localparam int FREEZE_CYCLES = 600;
  localparam int TEST_WIDTH = (MAX_WIDTH < 512) ? MAX_WIDTH : 512;

  typedef enum int {
    MESH_OFF,
    MESH_IDENTITY,
    MESH_RADIAL,
    MESH_OFFSET,
    MESH_ROLLED,
    MESH_BACK,
    MESH_SPAN,
    MESH_ZOOM,
    MESH_SATURATE,
    MESH_ZERO,
    MESH_RANDOM
  } kind_e;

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

  function automatic int pick(int low, int high);
    return low + int'(rand32() % (high - low + 1));
  endfunction

  function automatic real uniform(real low, real high);
    return low + (high - low) * real'(rand32() % 1000001) / 1000000.0;
  endfunction

  // ==========================================================================
  // Clock, reset, design
  // ==========================================================================
  logic                       clk;
  logic                       rst_n = 1'b0;
  bank_t  [              1:0] bank;
  logic                       knot_valid;
  logic   [AXI_DATA_BITS-1:0] knot_data;
  logic   [KNOT_ROW_BITS-1:0] knot_free;
  logic   [              1:0] seed_valid;
  logic   [              1:0] seed_ready;
  mitem_t [              1:0] seed;
  logic                       mesh_flag;
  logic                       mesh_flag_bank;
  logic                       pace;
  logic                       pace_bank;
  logic                       busy;

  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  fdb_mesh #(
      .EYE(EYE)
  ) u_dut (
      .i_clk           (clk),
      .i_rst_n         (rst_n),
      .i_bank          (bank),
      .i_knot_valid    (knot_valid),
      .i_knot_data     (knot_data),
      .o_knot_free     (knot_free),
      .o_seed_valid    (seed_valid),
      .i_seed_ready    (seed_ready),
      .o_seed          (seed),
      .o_mesh_flag     (mesh_flag),
      .o_mesh_flag_bank(mesh_flag_bank),
      .o_pace          (pace),
      .o_pace_bank     (pace_bank),
      .o_busy          (busy)
  );

  // ==========================================================================
  // Session state and failures
  // ==========================================================================
  mesh_frame frames           [$];
  int        num_frames;
  int        errors;
  int        messages;
  int        checks;
  int        items_checked;
  int        beats_sent;
  int        flag_events;
  int        pace_events;
  longint    cycle;
  longint    progress_cycle;
  int        ready_percent;
  int        knot_gap_percent;
  int        frame_gap;
  int        flag_seen        [$];
  int        pace_seen        [$];

  function automatic void fail(string message);
    errors++;
    if (messages < MAX_MESSAGES) begin
      $display("tb_mesh: FAIL at cycle %0d: %s", cycle, message);
    end else if (messages == MAX_MESSAGES) begin
      $display("tb_mesh: further failures of this session not shown");
    end
    messages++;
  endfunction

  // ==========================================================================
  // Meshes
  // ==========================================================================
  // Stimulus meshes come from a class, whose methods are compiled once rather
  // than at every session that builds a frame.
  class mesh_builder;
    int unsigned state;

    function new(int unsigned start);
      state = start;
    endfunction

    function int unsigned rand32();
      state ^= state << 13;
      state ^= state >> 17;
      state ^= state << 5;
      return state;
    endfunction

    function bit chance(int percent);
      return (rand32() % 100) < percent;
    endfunction

    function int pick(int low, int high);
      return low + int'(rand32() % (high - low + 1));
    endfunction

    function int to_word(real pixels);
      real scaled;
      scaled = pixels * 256.0;
      if (scaled > 2147483647.0) begin
        return 32'h7FFF_FFFF;
      end
      if (scaled < -2147483648.0) begin
        return 32'h8000_0000;
      end
      return $rtoi(scaled);
    endfunction

    // Knot values a few LSBs off the curve exercise every fraction bit
    function int jitter();
      return pick(-3, 3);
    endfunction

    function mesh_frame make(kind_e kind, int width, int height, int out_width, int out_height,
                             real a, real b);
      mesh_frame frame;
      real       cx;
      real       cy;
      real       sx;
      real       sy;
      frame = new(width, height, out_width, out_height, kind != MESH_OFF);
      cx    = width / 2.0;
      cy    = height / 2.0;
      sx    = real'(width) / real'(frame.out_width);
      sy    = real'(height) / real'(frame.out_height);
      for (int j = 0; j < frame.knot_rows; j++) begin
        for (int i = 0; i < frame.knots; i++) begin
          real qx;
          real qy;
          real px;
          real py;
          real r2;
          int  x;
          int  y;
          qx = i * CELL * sx;
          qy = j * CELL * sy;
          px = qx;
          py = qy;
          case (kind)
            MESH_RADIAL: begin
              r2 = ((qx - cx) * (qx - cx) + (qy - cy) * (qy - cy)) / (cy * cy);
              px = cx + (qx - cx) * (1.0 + a * r2) + b;
              py = cy + (qy - cy) * (1.0 + a * r2) + b;
            end
            MESH_OFFSET: begin
              px = i * CELL + a;
              py = j * CELL + b;
            end
            MESH_ROLLED: begin
              px = cx + (qx - cx) * $cos(a) - (qy - cy) * $sin(a);
              py = cy + (qx - cx) * $sin(a) + (qy - cy) * $cos(a);
            end
            MESH_BACK: begin
              py = qy - ((j % 3 == 2) ? a : 0.0);
            end
            MESH_SPAN: begin
              py = qy + ((i % 2 == 1) ? a : 0.0);
            end
            MESH_ZOOM: begin
              py = cy + (qy - cy) * a;
            end
            default: begin
            end
          endcase
          x = to_word(px);
          y = to_word(py);
          if (kind != MESH_IDENTITY && kind != MESH_SPAN) begin
            x += jitter();
            y += jitter();
          end
          if (kind == MESH_SATURATE) begin
            case (rand32() % 6)
              0: x = int'(rand32());
              1: y = int'(rand32());
              2: y = chance(50) ? 32'h7FFF_FFFF : 32'h8000_0000;
              3: y = (chance(50) ? 1 : -1) * ((1 << 20) + pick(-2, 2));
              4: x = (chance(50) ? 1 : -1) * ((1 << 20) + pick(-2, 2));
              default: begin
              end
            endcase
          end
          if (kind == MESH_ZERO) begin
            x = 0;
            y = 0;
          end
          if (kind == MESH_RANDOM) begin
            x = pick(-64 * 256, (width + 64) * 256);
            y = int'(qy * 256.0) + pick(-24 * 256, 24 * 256);
          end
          frame.set_knot(i, j, x, y);
        end
      end
      frame.prepare();
      frame.name = $sformatf("%s %0dx%0d out %0dx%0d", kind.name(), width, height, frame.out_width,
                             frame.out_height);
      return frame;
    endfunction

  endclass

  mesh_builder builder = new(32'h6C8E_9CF5);

  function automatic int random_width(int limit);
    return 64 * pick(1, limit / 64);
  endfunction

  function automatic int random_height(int limit);
    return 2 * pick(1, limit / 2);
  endfunction

  task automatic add(kind_e kind, int width, int height, int out_width, int out_height,
                     real a = 0.0, real b = 0.0);
    frames.push_back(builder.make(kind, width, height, out_width, out_height, a, b));
    flag_seen.push_back(0);
    pace_seen.push_back(0);
  endtask

  // ==========================================================================
  // Banks: loaded in sequence order, released once both streams finish
  // ==========================================================================
  int     next_load;
  int     load_delay;
  int     next_release;
  longint release_at   [$];
  bit     bank_early;

  always @(posedge clk) begin
    if (!rst_n && !bank_early) begin
      bank         <= '0;
      next_load    <= 0;
      load_delay   <= 0;
      next_release <= 0;
    end else begin
      if (next_release < next_load && release_at[next_release] >= 0
          && cycle >= release_at[next_release]) begin
        int f;
        f = next_release;
        checks++;
        if (flag_seen[f] != frames[f].flags) begin
          fail($sformatf(
               "frame %0d (%s): %0d mesh flag events, expected %0d",
               f,
               frames[f].name,
               flag_seen[f],
               frames[f].flags
               ));
        end
        if (pace_seen[f] != frames[f].paces) begin
          fail($sformatf(
               "frame %0d (%s): %0d pace events, expected %0d",
               f,
               frames[f].name,
               pace_seen[f],
               frames[f].paces
               ));
        end
        bank[f%2].valid <= 1'b0;
        next_release <= f + 1;
        load_delay <= (frame_gap > 0) ? frame_gap : int'(rand32() % 8);
        progress_cycle = cycle;
      end else if (load_delay > 0) begin
        load_delay <= load_delay - 1;
      end else if (next_load < num_frames && next_load - next_release < 2
                   && (frame_gap == 0 || next_load == next_release)) begin
        bank_t     bk;
        mesh_frame fr;
        fr                                        = frames[next_load];
        bk                                        = '0;
        bk.valid                                  = 1'b1;
        bk.job.seq                                = SEQ_BITS'(next_load);
        bk.job.width                              = DIM_BITS'(fr.width);
        bk.job.height                             = DIM_BITS'(fr.height);
        bk.job.mesh_en                            = fr.mesh_en;
        bk.job.out_width                          = DIM_BITS'(fr.out_width);
        bk.job.out_height                         = DIM_BITS'(fr.out_height);
        bk.job.plane[int'(PLANE_E0_M)+EYE].addr   = AXI_ADDR_BITS'(next_load + 1) << 20;
        bk.job.plane[int'(PLANE_E0_M)+EYE].stride = 32'(256 * ((fr.knots * 8 + 255) / 256));
        bank[next_load%2] <= bk;
        next_load <= next_load + 1;
        load_delay <= int'(rand32() % 8);
      end
    end
  end

  // ==========================================================================
  // Read engine: knot rows in running order, below the free limit only
  // ==========================================================================
  // The free limit wraps at KNOT_ROW_BITS and moves by at most two rows a
  // clock, so its unwrapped value follows from the step since the last clock.
  logic   [KNOT_ROW_BITS-1:0] knot_free_seen;
  longint                     knot_base;

  function automatic longint knot_limit();
    return knot_base + longint'(KNOT_ROW_BITS'(knot_free - knot_free_seen));
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      knot_base      <= 0;
      knot_free_seen <= '0;
    end else begin
      knot_base      <= knot_limit();
      knot_free_seen <= knot_free;
    end
  end

  int unsigned read_row;
  int          read_frame;
  int          read_knot_row;
  int          read_beat;
  int unsigned beat_row;

  always @(posedge clk) begin
    if (!rst_n) begin
      read_row      <= 0;
      read_frame    <= 0;
      read_knot_row <= 0;
      read_beat     <= 0;
      knot_valid    <= 1'b0;
      knot_data     <= {8{rand32()}};
    end else begin
      int f;
      f = read_frame;
      while (f < next_load && !frames[f].mesh_en) begin
        f++;
      end
      knot_valid <= 1'b0;
      knot_data  <= {8{rand32()}};
      if (f < next_load && longint'(read_row) < knot_limit() && !chance(knot_gap_percent)) begin
        logic [AXI_DATA_BITS-1:0] filler;
        int                       beat;
        int                       row;
        filler = {rand32(), rand32(), rand32(), rand32(), rand32(), rand32(), rand32(), rand32()};
        beat   = read_beat;
        row    = read_knot_row;
        knot_valid <= 1'b1;
        knot_data  <= frames[f].beat(row, beat, filler);
        beat_row   <= read_row;
        beats_sent++;
        progress_cycle = cycle;
        beat++;
        if (beat == frames[f].beats_per_row()) begin
          beat = 0;
          row++;
          read_row <= read_row + 1;
          if (row == frames[f].knot_rows) begin
            row = 0;
            f++;
          end
        end
        read_beat     <= beat;
        read_knot_row <= row;
      end
      read_frame <= f;
    end
  end

  // ==========================================================================
  // Reverse warper models: items checked in order on each stream
  // ==========================================================================
  int     take_frame  [2];
  int     take_row    [2];
  int     take_index  [2];
  bit     rate_mode;
  bit     freeze_mode;
  longint head_cycle  [$];
  int     frame_worst;

  always @(posedge clk) begin
    seed_ready <= {!chance(100 - ready_percent), !chance(100 - ready_percent)};
    if (freeze_mode) begin
      int stopped;
      stopped = int'(cycle / longint'(FREEZE_CYCLES));
      seed_ready[stopped[0]] <= 1'b0;
    end
    if (!rst_n) begin
      take_frame = '{0, 0};
      take_row   = '{0, 0};
      take_index = '{0, 0};
    end else begin
      for (int e = 0; e < 2; e++) begin
        if (seed_valid[e] && seed_ready[e]) begin
          int f;
          int row;
          int index;
          f     = take_frame[e];
          row   = take_row[e];
          index = take_index[e];
          checks++;
          progress_cycle = cycle;
          if (f >= num_frames) begin
            fail($sformatf("stream %0d: item after the last frame (head %0b)", e, seed[e].head));
          end else begin
            mitem_t expected;
            expected = frames[f].item(row, index);
            items_checked++;
            if (seed[e] !== expected) begin
              fail($sformatf(
                   "stream %0d frame %0d (%s) row %0d item %0d: got %s expected %s",
                   e,
                   f,
                   frames[f].name,
                   row,
                   index,
                   show(
                       seed[e]
                   ),
                   show(
                       expected
                   )
                   ));
            end
            if (rate_mode && e == 0 && index == 0) begin
              if (row == 0) begin
                head_cycle.delete();
                frame_worst = 0;
              end
              head_cycle.push_back(cycle);
              if (row > CELL) begin
                int spacing;
                spacing = int'(cycle - head_cycle[row-1]);
                if (spacing > frame_worst) begin
                  frame_worst = spacing;
                end
                if (spacing > frames[f].out_width) begin
                  fail($sformatf(
                       "frame %0d row %0d: header %0d cycles after the last, OUT_W %0d",
                       f,
                       row,
                       spacing,
                       frames[f].out_width
                       ));
                end
              end
            end
            index++;
            if (index == frames[f].items_per_row()) begin
              index = 0;
              row++;
              if (row == frames[f].out_height) begin
                if (rate_mode && e == 0) begin
                  $display("tb_mesh: full rate %s: %0d cycles per row, at most %0d after row %0d",
                           frames[f].name, int'(head_cycle[row-1] - head_cycle[0]) / (row - 1),
                           frame_worst, CELL);
                end
                row = 0;
                f++;
                if (take_frame[1-e] >= f) begin
                  int delay;
                  delay           = RELEASE_MIN + int'(rand32() % 32);
                  release_at[f-1] = cycle + longint'(delay);
                end
              end
            end
          end
          take_frame[e] = f;
          take_row[e]   = row;
          take_index[e] = index;
        end
      end
    end
  end

  function automatic string show(mitem_t item);
    if (item.head) begin
      return $sformatf("head lit %0b y %0d..%0d", item.range.lit, item.range.y_lo, item.range.y_hi);
    end
    return $sformatf(
        "seed%s x %0d y %0d dx %0d dy %0d",
        item.range != '0 ? " (range set)" : "",
        item.seed.x,
        item.seed.y,
        item.seed.dx,
        item.seed.dy
    );
  endfunction

  // ==========================================================================
  // Event, handshake, free limit and busy monitors
  // ==========================================================================
  logic                       rst_n_r;
  mitem_t [              1:0] seed_r;
  logic   [              1:0] held_r;
  logic   [KNOT_ROW_BITS-1:0] knot_free_r;
  int                         idle_cycles;
  int                         idle_checked;

  function automatic int event_frame(logic event_bank);
    for (int f = next_release; f < next_load; f++) begin
      if (f % 2 == int'(event_bank)) begin
        return f;
      end
    end
    return -1;
  endfunction

  always @(posedge clk) begin
    rst_n_r <= rst_n;
    if (!rst_n) begin
      held_r      <= 2'b00;
      knot_free_r <= '0;
      idle_cycles <= 0;
      if (!rst_n_r && (seed_valid != 2'b00 || mesh_flag || pace || busy)) begin
        fail("valid, event or busy asserted in reset");
      end
    end else begin
      int f;
      if (mesh_flag) begin
        flag_events++;
        f = event_frame(mesh_flag_bank);
        if (f < 0) begin
          fail($sformatf("mesh flag event for bank %0d with no frame in it", mesh_flag_bank));
        end else begin
          flag_seen[f]++;
        end
      end
      if (pace) begin
        pace_events++;
        f = event_frame(pace_bank);
        if (f < 0) begin
          fail($sformatf("pace event for bank %0d with no frame in it", pace_bank));
        end else begin
          pace_seen[f]++;
        end
      end

      for (int e = 0; e < 2; e++) begin
        if (held_r[e] && (!seed_valid[e] || seed[e] !== seed_r[e])) begin
          fail($sformatf("stream %0d: item withdrawn or changed while not taken", e));
        end
      end
      held_r <= seed_valid & ~seed_ready;
      seed_r <= seed;

      if (knot_valid && longint'(beat_row) >= knot_limit()) begin
        fail($sformatf("knot row %0d delivered at free limit %0d", beat_row, knot_limit()));
      end
      if (rst_n_r && KNOT_ROW_BITS'(knot_free - knot_free_r) > KNOT_ROW_BITS'(2)) begin
        fail($sformatf("knot free limit moved from %0d to %0d", knot_free_r, knot_free));
      end
      knot_free_r <= knot_free;

      if (seed_valid != 2'b00 && !busy) begin
        fail("item offered while not busy");
      end
      idle_cycles <= (bank[0].valid || bank[1].valid) ? 0 : idle_cycles + 1;
      idle_checked += int'(idle_cycles >= IDLE_LIMIT);
      if (idle_cycles >= IDLE_LIMIT && busy) begin
        fail($sformatf("busy %0d cycles after the last frame was released", idle_cycles));
      end
    end
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
  end

  // ==========================================================================
  // Sessions
  // ==========================================================================
  task automatic restart(int ready, int knot_gap, int gap = 0);
    rst_n <= 1'b0;
    bank_early = 1'b0;
    repeat (3) @(posedge clk);
    frames.delete();
    flag_seen.delete();
    pace_seen.delete();
    release_at.delete();
    num_frames       = 0;
    ready_percent    = ready;
    knot_gap_percent = knot_gap;
    frame_gap        = gap;
    messages         = 0;
    rate_mode        = 1'b0;
    freeze_mode      = 1'b0;
  endtask

  // Reset ends with the frames in place, so the first bank loads in the first cycle after it
  task automatic start();
    num_frames = frames.size();
    foreach (frames[f]) begin
      release_at.push_back(-1);
    end
    bank_early = 1'b1;
    @(posedge clk);
    rst_n <= 1'b1;
    progress_cycle = cycle;
  endtask

  task automatic wait_done();
    while (next_release < num_frames || !rst_n) begin
      @(posedge clk);
      if (cycle - progress_cycle > longint'(STALL_LIMIT)) begin
        fail($sformatf(
             "stalled at frame, row and item %0d %0d %0d and %0d %0d %0d",
             take_frame[0],
             take_row[0],
             take_index[0],
             take_frame[1],
             take_row[1],
             take_index[1]
             ));
        fail($sformatf("%0d knot rows sent, free limit %0d", read_row, knot_limit()));
        return;
      end
    end
    repeat (IDLE_LIMIT + 8) @(posedge clk);
    checks++;
    if (busy) begin
      fail("still busy after every frame was released");
    end
  endtask

  int passed = 0;
  int failed = 0;

  task automatic score(string name);
    if (errors == 0) begin
      passed++;
      $display("tb_mesh: %s passed", name);
    end else begin
      failed++;
      $display("tb_mesh: %s FAILED (%0d errors)", name, errors);
    end
    errors = 0;
  endtask

  // Expected items of an identity mesh equal those of the mesh disabled
  task automatic compare_identity(mesh_frame on, mesh_frame off);
    for (int row = 0; row < on.out_height; row++) begin
      for (int index = 0; index < on.items_per_row(); index++) begin
        if (on.item(row, index) !== off.item(row, index)) begin
          fail($sformatf(
               "reference: identity item %0d of row %0d differs from the mesh off", index, row));
          return;
        end
      end
    end
  endtask

  task automatic run_session(string name);
    start();
    wait_done();
    score(name);
  endtask

  initial begin
    int w;
    int h;
    int frames_left;
    kind_e kind;
    int heights[6];

    cycle         = 0;
    checks        = 0;
    errors        = 0;
    items_checked = 0;
    beats_sent    = 0;
    idle_checked  = 0;
    flag_events   = 0;
    pace_events   = 0;
    rst_n_r       = 1'b1;
    bank_early    = 1'b0;
    bank          = '0;
    knot_valid    = 1'b0;
    seed_ready    = 2'b00;
    if (pace_slack() != PACE_SLACK) begin
      fail($sformatf("package PACE_SLACK %0d, specification gives %0d", PACE_SLACK, pace_slack()));
    end

    // Mesh disabled, identity positions and no knot rows
    restart(70, 0);
    add(MESH_OFF, 64, 2, 0, 0);
    for (int k = 0; k < 4; k++) begin
      add(MESH_OFF, random_width(TEST_WIDTH), random_height(96), 0, 0);
    end
    run_session("mesh disabled");

    // Identity mesh, the same items as the mesh disabled
    restart(70, 30);
    for (int k = 0; k < 3; k++) begin
      w = random_width(TEST_WIDTH);
      h = random_height(100);
      add(MESH_IDENTITY, w, h, w, h);
      add(MESH_OFF, w, h, 0, 0);
      compare_identity(frames[2*k], frames[2*k+1]);
    end
    run_session("identity mesh");

    // Smooth meshes: radial, offset and minifying
    restart(75, 40);
    add(MESH_RADIAL, TEST_WIDTH, 128, TEST_WIDTH, 128, 0.03, 0.0);
    add(MESH_RADIAL, TEST_WIDTH, 128, TEST_WIDTH, 128, -0.05, 0.5);
    add(MESH_OFFSET, 256, 160, 256, 128, 17.25, 40.0);
    add(MESH_OFFSET, 256, 128, 192, 96, -9.5, -0.375);
    add(MESH_RADIAL, TEST_WIDTH, 256, TEST_WIDTH / 2, 64, 0.02, 0.0);
    add(MESH_RADIAL, 256, 1024, 128, 64, 0.0, 0.0);
    run_session("smooth meshes");

    // Knots beyond the 21-bit range, and zero knots as a failed read leaves them
    restart(80, 20);
    add(MESH_ZERO, 128, 64, 128, 64);
    add(MESH_SATURATE, 256, 96, 256, 96);
    add(MESH_SATURATE, 128, 64, 64, 64);
    add(MESH_SATURATE, TEST_WIDTH, 64, TEST_WIDTH, 40);
    run_session("saturated knots");

    // A mesh that goes back, ranges around the ring size, a rolled mesh
    restart(80, 20);
    add(MESH_BACK, 256, 160, 256, 160, 12.0);
    add(MESH_BACK, 256, 200, 256, 200, 40.0);
    add(MESH_SPAN, 256, 96, 256, 96, real'(RING_ROWS - 1));
    add(MESH_SPAN, 256, 96, 256, 96, real'(RING_ROWS));
    add(MESH_ROLLED, TEST_WIDTH, 160, TEST_WIDTH, 160, 0.12);
    run_session("going back and wide ranges");

    // Rows wholly above or below the view
    restart(80, 20);
    add(MESH_OFFSET, 256, 128, 256, 128, 0.0, -70.0);
    add(MESH_OFFSET, 256, 128, 256, 128, 0.0, 90.5);
    add(MESH_OFFSET, 128, 64, 128, 64, 0.0, -500.0);
    add(MESH_OFFSET, 128, 64, 128, 64, 0.0, 64.0);
    add(MESH_RADIAL, 256, 96, 256, 96, 0.4, 0.0);
    add(MESH_OFFSET, 128, 2048, 128, 64, 0.0, 2010.0);
    add(MESH_OFFSET, 128, 2048, 64, 66, 0.0, 2047.5);
    run_session("unlit rows");

    // Prompt knot rows for slow warpers, then slow knot rows for fast warpers
    restart(15, 0);
    add(MESH_RADIAL, 128, 128, 128, 128, 0.03, 0.0);
    add(MESH_RANDOM, 64, 96, 64, 96);
    add(MESH_OFF, 64, 32, 0, 0);
    add(MESH_RADIAL, 128, 2048, 128, 64, 0.0, 0.0);
    run_session("slow warpers");
    restart(100, 90);
    add(MESH_RADIAL, 128, 128, 128, 128, 0.03, 0.0);
    add(MESH_OFF, 64, 32, 0, 0);
    add(MESH_RANDOM, TEST_WIDTH, 96, TEST_WIDTH, 96);
    run_session("slow knot rows");

    // Each warper in turn stops taking items for a while
    restart(80, 20);
    freeze_mode = 1'b1;
    add(MESH_RADIAL, 256, 160, 256, 160, 0.03, 0.0);
    add(MESH_OFF, 128, 64, 0, 0);
    add(MESH_RADIAL, 128, 96, 64, 96, -0.03, 0.0);
    run_session("one warper stopped");

    // Three knot columns, full width, heights off the cell grid
    restart(75, 30);
    add(MESH_RADIAL, 64, 96, 64, 96, 0.05, 0.0);
    add(MESH_OFFSET, TEST_WIDTH, 64, 64, 34, 100.0, 3.0);
    add(MESH_RADIAL, MAX_WIDTH, 40, MAX_WIDTH, 34, 0.01, 0.0);
    add(MESH_OFF, MAX_WIDTH, 34, 0, 0);
    heights = '{2, 30, 32, 34, 62, 66};
    foreach (heights[k]) begin
      add(MESH_RADIAL, 128, 96, 128, heights[k], 0.02, 0.0);
    end
    run_session("knot columns and heights");

    // Pace: vertical magnification falls behind, minification keeps up
    restart(80, 20);
    add(MESH_ZOOM, 128, 256, 128, 256, 0.9);
    add(MESH_ZOOM, 256, 256, 128, 192, 0.75);
    add(MESH_ZOOM, 128, 512, 128, 256, 1.0);
    add(MESH_RADIAL, 128, 512, 64, 128, 0.0, 0.0);
    add(MESH_ZOOM, 256, 256, 256, 256, 0.5);
    run_session("pace");

    // Frames back to back with the mesh on and off in turn
    restart(70, 30);
    for (int k = 0; k < 8; k++) begin
      w = random_width(TEST_WIDTH);
      h = random_height(80);
      add((k % 2 == 1) ? MESH_OFF : MESH_RADIAL, w, h, w, random_height(h), 0.02, 0.0);
    end
    run_session("mesh on and off back to back");

    // Idle gaps between frames, busy falls after each
    restart(70, 30, 200);
    add(MESH_RADIAL, 128, 64, 128, 64, 0.02, 0.0);
    add(MESH_OFF, 128, 32, 0, 0);
    add(MESH_OFFSET, 128, 64, 64, 40, 4.0, 4.0);
    run_session("idle gaps");

    // Reset in mid-frame, then fresh frames
    restart(70, 30);
    add(MESH_RADIAL, 256, 128, 256, 128, 0.02, 0.0);
    add(MESH_OFF, 256, 64, 0, 0);
    add(MESH_RADIAL, 256, 128, 256, 128, 0.02, 0.0);
    start();
    repeat (300 + rand32() % 600) @(posedge clk);
    if (next_release != 0 || take_frame[0] != 0) begin
      fail("mid-frame reset came after the first frame");
    end
    restart(70, 30);
    add(MESH_OFFSET, 256, 96, 256, 96, 2.0, 5.0);
    add(MESH_OFF, 128, 64, 0, 0);
    add(MESH_RADIAL, 128, 64, 128, 64, -0.02, 0.0);
    run_session("reset in mid-frame");

    // Random frames of every kind
    restart(65, 40);
    for (int k = 0; k < 12; k++) begin
      int ow;
      int oh;
      w    = random_width(TEST_WIDTH);
      h    = random_height(160);
      ow   = random_width(w);
      oh   = random_height(h);
      kind = kind_e'(rand32() % 11);
      add(kind, w, h, ow, oh, uniform(-0.1, 0.1), uniform(-20.0, 20.0));
    end
    run_session("random frames");

    // Full rate: consumers always ready and knot rows without gaps
    restart(100, 0);
    rate_mode = 1'b1;
    add(MESH_RADIAL, 64, 160, 64, 160, 0.02, 0.0);
    add(MESH_OFF, 64, 160, 0, 0);
    add(MESH_RADIAL, 256, 256, 128, 160, 0.02, 0.0);
    add(MESH_RADIAL, TEST_WIDTH, 96, TEST_WIDTH, 96, 0.02, 0.0);
    run_session("full rate");

    $display("tb_mesh: %0d items, %0d knot beats, %0d flag events, %0d pace events, %0d checks",
             items_checked, beats_sent, flag_events, pace_events, checks);
    $display("tb_mesh: %0d idle cycles checked for busy", idle_checked);
    $display("mesh: %0d passed, %0d failed", passed, failed);
    if (failed != 0) begin
      $fatal(1);
    end
    $finish;
  end

endmodule
