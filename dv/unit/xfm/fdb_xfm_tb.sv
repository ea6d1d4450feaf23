// ============================================================================
// fdb_xfm_tb.sv : transform generator unit testbench
// ============================================================================

module fdb_xfm_tb;

  import fdb_pkg::*;

  import "DPI-C" function int xfm_setup(
    input int depth_bits,
    input int band
  );
  import "DPI-C" function int xfm_job_field(
    input int index,
    input int field
  );
  import "DPI-C" function void xfm_put_entry(
    input int kind,
    input int map,
    input int entry,
    input longint value
  );
  import "DPI-C" function void xfm_put_misc(
    input longint g,
    input int weight0,
    input int weight1,
    input int dir_left,
    input int bound0,
    input int bound1,
    input int bound2,
    input int bound3,
    input int pose_flag
  );
  import "DPI-C" function int xfm_check(input int index);
  import "DPI-C" function int xfm_check_frame(input int index);
  import "DPI-C" function int xfm_check_strip(
    input int index,
    input int strip
  );
  import "DPI-C" function int xfm_job_strip_log2(input int index);
  import "DPI-C" function int xfm_pose_word(
    input int index,
    input int ref_index,
    input int strip,
    input int word
  );
  import "DPI-C" function int xfm_pose_failed(
    input int index,
    input int ref_index,
    input int burst
  );
  import "DPI-C" function void xfm_report();
  import "DPI-C" function int xfm_failures();

  localparam int WATCHDOG    = 40000;
  localparam int RESET_JOB   = 4;
  localparam int RESET_DELAY = 700;
  localparam int BURST       = 4;

  // Programs a job is taken with
  localparam string KIND_NAME[3] = '{"frame part alone", "with first strip, strips off",
                                     "with first strip, strips on"};
  localparam string STRIPS_NAME[2] = '{"strips off", "strips on"};

  logic                                 clk;
  logic                                 rst_n;
  logic                                 job_valid;
  job_t                                 job;
  logic                                 job_take;
  bank_t  [1:0]                         bank;
  logic   [1:0]                         bank_loaded;
  logic   [1:0]                         bank_forward;
  logic   [1:0][3:0]                    bank_reverse;
  logic   [1:0][1:0]                    bank_blend;
  logic   [1:0]                         bank_release;
  logic                                 pose_event;
  logic                                 pose_bank;
  logic                                 busy;
  logic                                 pose_valid;
  logic                                 pose_ref;
  logic                                 pose_beat;
  logic   [AXI_DATA_BITS-1:0]           pose_data;
  logic                                 pose_err;
  logic   [1:0]                         pose_free;
  strip_t [1:0][STRIP_SLOTS-1:0]        strip;
  logic   [3:0][ROW_BITS-1:0]           fwd_rows;
  logic   [3:0][ROW_BITS-1:0]           rev_need;

  fdb_xfm u_dut (
      .i_clk         (clk),
      .i_rst_n       (rst_n),
      .i_job_valid   (job_valid),
      .i_job         (job),
      .o_job_take    (job_take),
      .o_bank        (bank),
      .o_bank_loaded (bank_loaded),
      .o_bank_forward(bank_forward),
      .o_bank_reverse(bank_reverse),
      .o_bank_blend  (bank_blend),
      .i_bank_release(bank_release),
      .o_pose_event  (pose_event),
      .o_pose_bank   (pose_bank),
      .o_busy        (busy),
      .i_pose_valid  (pose_valid),
      .i_pose_ref    (pose_ref),
      .i_pose_beat   (pose_beat),
      .i_pose_data   (pose_data),
      .i_pose_err    (pose_err),
      .o_pose_free   (pose_free),
      .o_strip       (strip),
      .i_fwd_rows    (fwd_rows),
      .i_rev_need    (rev_need)
  );

  initial clk = 1'b0;
  always #5 clk = !clk;

  // Busy from a take until its bank is valid
  a_busy_after_take : assert property (@(posedge clk) disable iff (!rst_n) job_take |=> busy)
    else $error("generator not busy after a take");

  // Take only into a free bank, and never idle past a job whose bank is free
  a_take_free_bank : assert property (@(posedge clk) disable iff (!rst_n)
    job_take |-> !bank[job.seq[0]].valid)
    else $error("job taken while its bank is valid");
  a_take_when_free : assert property (@(posedge clk) disable iff (!rst_n)
    (u_dut.state_r == u_dut.ST_IDLE) && job_valid && !bank[job.seq[0]].valid
      |-> job_take || u_dut.strip_start)
    else $error("generator idle with a job whose bank is free");

  // Loaded from the take, frame-level forward results before the whole bank
  a_loaded_after_take : assert property (@(posedge clk) disable iff (!rst_n)
    job_take |=> bank_loaded[$past(job.seq[0])])
    else $error("bank not loaded after a take");
  a_forward_loaded : assert property (@(posedge clk) disable iff (!rst_n)
    ((bank_forward & ~bank_loaded) == '0) && ((valid_bits() & ~bank_forward) == '0))
    else $error("forward results without a loaded bank, or a valid bank without them");
  for (genvar b = 0; b < 2; b++) begin : g_reverse
    a_reverse_loaded : assert property (@(posedge clk) disable iff (!rst_n)
      ((bank_reverse[b] == '0) || bank_loaded[b]) && (!bank[b].valid || (bank_reverse[b] == '1)))
      else $error("reverse results without a loaded bank, or a valid bank without them");
    a_blend_loaded : assert property (@(posedge clk) disable iff (!rst_n)
      ((bank_blend[b] == '0) || bank_loaded[b]) && (!bank[b].valid || (bank_blend[b] == '1)))
      else $error("blend items without a loaded bank, or a valid bank without them");
  end

  // ==========================================================================
  // Scoreboard state
  // ==========================================================================
  typedef logic [G_BITS-1:0] g_t;
  typedef logic [WEIGHT_BITS-1:0] weight_t;

  // Cycles from the take to one step, over all jobs
  typedef struct {
    int min;
    int max;
    int sum;
    int count;
  } span_t;

  // One strip expected from the generator, in running order
  typedef struct {
    int                  index;
    int                  seq;
    int                  number;
    int                  strips;
    logic [ROW_BITS-1:0] last_row;
  } strip_rec_t;

  typedef struct {
    int                  due;
    int                  seq;
    int                  run;
    logic                lost;
    logic [ROW_BITS-1:0] row;
  } release_t;

  int                  num_jobs;
  int                  cycle;
  int                  idle_cycles;
  int                  passed;
  int                  failed;
  int                  outstanding;
  int                  job_of_seq    [int];
  job_t                sent_of_seq   [int];
  int                  take_cycle    [int];
  int                  take_run      [int];
  int                  strips_done   [int];
  logic                strip_flags   [int];
  span_t               latency       [3];
  int                  kind_of_seq   [int];
  int                  pose_events;
  int                  flagged_strips;
  logic [1:0]          seen;
  logic [1:0]          forward_seen;
  logic [3:0]          reverse_seen  [2];
  g_t                  g_copy        [2][4];
  span_t               reverse       [4];
  int                  release_wait  [2];
  logic [1:0]          blend_seen    [2];
  int                  blend_cycle   [2][2];
  logic [2:0]          blend_stored  [2][2];
  weight_t             weight_copy   [2][2];
  logic [1:0]          dir_copy      [2][2];
  span_t               blend         [3][2];
  strip_rec_t          expected      [$];
  release_t            releases      [$];
  logic [ROW_BITS-1:0] row_base;
  int                  run_count;
  int                  formed;
  int                  checked;
  logic [3:0][15:0]    bounds        [int];
  int                  formed_cycle  [int];
  logic                strip_fwd_seen;
  logic [3:0]          strip_rev_seen;
  strip_t [1:0]        strip_fwd_copy;
  strip_t [1:0]        strip_rev_copy;
  span_t               first_forward [2];
  span_t               first_reverse [2][4];
  span_t               strip_span;
  span_t               strip_forward;
  int                  form_cycle;
  int                  event_due;
  int                  strips_checked;
  int                  failed_entries;
  int                  interleaved;
  int                  with_first;
  int                  frame_alone;

  // Adds the cycles since the take of sequence seq, when that take was seen
  task automatic note_seq_span(inout span_t span, input int seq);
    int taken;
    if (take_cycle.exists(seq)) begin
      taken = cycle - take_cycle[seq];
      span.min = (taken < span.min) ? taken : span.min;
      span.max = (taken > span.max) ? taken : span.max;
      span.sum += taken;
      span.count++;
    end
  endtask

  task automatic note_span(inout span_t span, input int b);
    note_seq_span(span, int'(bank[b].job.seq));
  endtask

  task automatic add_span(inout span_t span, input int value);
    span.min = (value < span.min) ? value : span.min;
    span.max = (value > span.max) ? value : span.max;
    span.sum += value;
    span.count++;
  endtask

  function automatic span_t empty_span();
    return '{min: 1 << 30, max: 0, sum: 0, count: 0};
  endfunction

  // Prints the span of one step, or fails a step never reached
  task automatic report_span(input span_t span, input string step);
    if (span.count == 0) begin
      $display("xfm: %s never reached", step);
      failed++;
    end else begin
      $display("xfm: %s: min %0d max %0d mean %0d over %0d", step, span.min, span.max,
               span.sum / span.count, span.count);
    end
  endtask

  function automatic logic [1:0] valid_bits();
    return {bank[1].valid, bank[0].valid};
  endfunction

  function automatic job_t make_job(input int index, input logic [SEQ_BITS-1:0] seq);
    job_t j;
    int   log2;
    j = '0;
    for (int c = 0; c < 4; c++) begin
      j.cam[c].fx = xfm_job_field(index, 16 * c + 0);
      j.cam[c].fy = xfm_job_field(index, 16 * c + 1);
      j.cam[c].cx = xfm_job_field(index, 16 * c + 2);
      j.cam[c].cy = xfm_job_field(index, 16 * c + 3);
      for (int k = 0; k < 9; k++) begin
        j.cam[c].rot[k] = xfm_job_field(index, 16 * c + 4 + k);
      end
      for (int k = 0; k < 3; k++) begin
        j.cam[c].trans[k] = xfm_job_field(index, 16 * c + 13 + k);
      end
    end
    j.near_mm      = xfm_job_field(index, 64);
    j.far_mm       = xfm_job_field(index, 65);
    j.width        = DIM_BITS'(xfm_job_field(index, 66));
    j.height       = DIM_BITS'(xfm_job_field(index, 67));
    j.seq          = seq;
    j.blend_thr    = QDEPTH_BITS'($urandom);
    j.bg_thr       = QDEPTH_BITS'($urandom);
    j.expand       = 2'($urandom);
    j.narrow       = 3'($urandom);
    j.isp_frame[0] = SEQ_BITS'($urandom);
    j.isp_frame[1] = SEQ_BITS'($urandom);
    for (int p = 0; p < NUM_PLANES; p++) begin
      j.plane[p].addr   = {8'($urandom), 32'($urandom)};
      j.plane[p].stride = $urandom;
    end
    log2 = xfm_job_strip_log2(index);
    j.strip_en   = (log2 != 0);
    j.strip_log2 = STRIP_LOG2_BITS'((log2 != 0) ? log2 : Y_BITS);
    j.strips     = STRIP_IDX_BITS'((log2 != 0) ? ((int'(j.height) >> log2) > 1 ?
        (int'(j.height) >> log2) : 1) : 1);
    j.pose_addr  = {{8'($urandom), 32'($urandom)}, {8'($urandom), 32'($urandom)}};
    return j;
  endfunction

  // ==========================================================================
  // Frame check
  // ==========================================================================
  task automatic check_bank(input int b);
    int seq;
    int index;
    int errors;
    seq    = int'(bank[b].job.seq);
    errors = 0;
    if (!job_of_seq.exists(seq) || (b != (seq & 1))) begin
      $display("xfm: bank %0d holds unknown sequence %0d", b, seq);
      failed++;
      return;
    end
    index = job_of_seq[seq];
    if (bank[b].job != sent_of_seq[seq]) begin
      $display("xfm: job %0d shadow copy differs from the job sent", index);
      errors++;
    end
    if (int'(bank[b].strip_base) != (take_run[seq] % (1 << STRIP_RUN_BITS))) begin
      $display("xfm: job %0d strip base %0d, expected %0d", index, bank[b].strip_base,
               take_run[seq]);
      errors++;
    end
    for (int m = 0; m < 4; m++) begin
      if (!reverse_seen[b][m]) begin
        $display("xfm: job %0d valid before reverse results %0d were published", index, m);
        errors++;
      end else if (bank[b].g != g_copy[b][m]) begin
        $display("xfm: job %0d g changed after reverse results %0d were published", index, m);
        errors++;
      end
    end
    for (int e = 0; e < 2; e++) begin
      if (!blend_seen[b][e] || (blend_cycle[b][e] >= cycle)) begin
        $display("xfm: job %0d valid before the blend items of eye %0d were published", index, e);
        errors++;
      end else if ((bank[b].weight[e] != weight_copy[b][e])
                   || (bank[b].dir_left[2*e+:2] != dir_copy[b][e])) begin
        $display("xfm: job %0d blend items of eye %0d changed after they were published", index,
                 e);
        errors++;
      end
    end
    put_frame(b);
    errors += xfm_check_frame(index);
    if (errors == 0) begin
      passed++;
    end else begin
      failed++;
    end
    note_span(latency[kind_of_seq[seq]], b);
  endtask

  task automatic put_frame(input int b);
    xfm_put_misc(longint'(bank[b].g), int'(bank[b].weight[0]), int'(bank[b].weight[1]),
                 int'(bank[b].dir_left), 0, 0, 0, 0, 0);
  endtask

  // ==========================================================================
  // Strip check
  // ==========================================================================
  // Forward map 2r + e sits in slot fwd[e] of reference r, reverse map
  // 2e + r and its qc in rev[e] and qc[e] of reference r.
  task automatic put_strip(input strip_t [1:0] slots, input logic [3:0][15:0] bound,
                           input logic flag, input int b);
    for (int r = 0; r < 2; r++) begin
      for (int e = 0; e < 2; e++) begin
        for (int k = 0; k < 9; k++) begin
          xfm_put_entry(0, 2 * r + e, k, longint'(slots[r].fwd[e].h0[k]));
          xfm_put_entry(1, 2 * r + e, k, longint'(slots[r].fwd[e].h1[k]));
          xfm_put_entry(2, 2 * e + r, k, longint'(slots[r].rev[e].h0[k]));
          xfm_put_entry(3, 2 * e + r, k, longint'(slots[r].rev[e].h1[k]));
        end
        xfm_put_entry(4, 2 * e + r, 0, longint'(slots[r].qc[e].c0));
        xfm_put_entry(5, 2 * e + r, 0, longint'(slots[r].qc[e].c1));
      end
    end
    xfm_put_misc(longint'(bank[b].g), int'(bank[b].weight[0]), int'(bank[b].weight[1]),
                 int'(bank[b].dir_left), int'(bound[0]), int'(bound[1]), int'(bound[2]),
                 int'(bound[3]), int'(flag));
  endtask

  function automatic logic slot_holds(input int run, input logic need_reverse);
    int slot;
    slot = run % STRIP_SLOTS;
    for (int r = 0; r < 2; r++) begin
      if (!strip[r][slot].fwd_valid || (int'(strip[r][slot].run) != run % (1 << STRIP_RUN_BITS))
          || (need_reverse && (strip[r][slot].rev_valid != '1))) begin
        return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  // Reverse map m = 2e + r has valid bit e in the slot of reference r
  function automatic logic map_holds(input int run, input int m);
    int slot;
    slot = run % STRIP_SLOTS;
    return strip[m%2][slot].rev_valid[m/2]
        && (int'(strip[m%2][slot].run) == run % (1 << STRIP_RUN_BITS));
  endfunction

  task automatic check_strips();
    strip_rec_t       rec;
    strip_t     [1:0] slots;
    int               errors;
    int               b;
    logic             flag;
    if (expected.size() == 0) begin
      return;
    end
    rec = expected[0];
    b   = rec.seq & 1;
    if (!strip_fwd_seen && slot_holds(checked, 1'b0)) begin
      strip_fwd_seen = 1'b1;
      for (int r = 0; r < 2; r++) begin
        strip_fwd_copy[r] = strip[r][checked%STRIP_SLOTS];
      end
      if (rec.number == 0) begin
        note_seq_span(first_forward[sent_of_seq[rec.seq].strip_en], rec.seq);
      end
    end
    for (int m = 0; m < 4; m++) begin
      if (!strip_rev_seen[m] && map_holds(checked, m)) begin
        if (!strip_fwd_seen) begin
          $display("xfm: job %0d strip %0d reverse map %0d valid before its forward maps",
                   rec.index, rec.number, m);
          failed++;
        end
        strip_rev_seen[m] = 1'b1;
        strip_rev_copy[m%2].rev[m/2] = strip[m%2][checked%STRIP_SLOTS].rev[m/2];
        strip_rev_copy[m%2].qc[m/2]  = strip[m%2][checked%STRIP_SLOTS].qc[m/2];
        if (rec.number == 0) begin
          note_seq_span(first_reverse[sent_of_seq[rec.seq].strip_en][m], rec.seq);
        end
      end
    end
    // The bank becomes valid at the clock edge that completes the strip of
    // a frame's combined program, so the check waits one cycle after it.
    if ((strip_rev_seen != '1) || !slot_holds(checked, 1'b1) || (formed <= checked)
        || (formed_cycle[checked] >= cycle)) begin
      return;
    end
    errors = 0;
    for (int r = 0; r < 2; r++) begin
      slots[r] = strip[r][checked%STRIP_SLOTS];
      if (slots[r].fwd != strip_fwd_copy[r].fwd) begin
        $display("xfm: job %0d strip %0d forward maps changed after they were published",
                 rec.index, rec.number);
        errors++;
      end
      if ((slots[r].rev != strip_rev_copy[r].rev) || (slots[r].qc != strip_rev_copy[r].qc)) begin
        $display("xfm: job %0d strip %0d reverse maps changed after they were published",
                 rec.index, rec.number);
        errors++;
      end
    end
    if (!bank[b].valid || (int'(bank[b].job.seq) != rec.seq)) begin
      $display("xfm: job %0d strip %0d formed without its valid bank", rec.index, rec.number);
      errors++;
    end
    flag = 1'b0;
    for (int m = 0; m < 4; m++) begin
      flag |= (int'(bounds[checked][m]) > BAND);
    end
    put_strip(slots, bounds[checked], flag, b);
    errors += xfm_check_strip(rec.index, rec.number);
    if (!sent_of_seq[rec.seq].strip_en) begin
      errors += xfm_check(rec.index);
    end
    if (errors == 0) begin
      passed++;
    end else begin
      failed++;
    end
    strips_checked++;
    strip_flags[rec.seq] = strip_flags[rec.seq] | flag;
    flagged_strips += int'(flag);
    releases.push_back('{due: cycle + (($urandom_range(0, 3) == 0) ? $urandom_range(1500, 4000) :
                                       $urandom_range(0, 300)), seq: rec.seq, run: checked,
                         lost: 1'b0, row: rec.last_row + 1'b1});
    void'(expected.pop_front());
    bounds.delete(checked);
    formed_cycle.delete(checked);
    checked++;
    strip_fwd_seen = 1'b0;
    strip_rev_seen = '0;
  endtask

  // A checked strip keeps its slot until the warpers pass its last row
  task automatic check_held();
    for (int k = 0; k < releases.size(); k++) begin
      if (!releases[k].lost && !slot_holds(releases[k].run, 1'b1)) begin
        $display("xfm: strip run %0d left its slot before the warpers passed row %0d",
                 releases[k].run, releases[k].row);
        releases[k].lost = 1'b1;
        failed++;
      end
    end
  endtask

  // Releases in running order, both eyes and both references at once
  task automatic drive_releases();
    if ((releases.size() != 0) && (cycle >= releases[0].due)) begin
      for (int k = 0; k < 4; k++) begin
        fwd_rows[k] = releases[0].row;
        rev_need[k] = releases[0].row;
      end
      strips_done[releases[0].seq] = strips_done[releases[0].seq] + 1;
      void'(releases.pop_front());
    end
  endtask

  // Bounds of the strip formed, and its pose event one cycle later
  task automatic watch_forming();
    if (event_due >= 0) begin
      if (pose_event != event_due[0] || (pose_event && (pose_bank != event_due[1]))) begin
        $display("xfm: pose event %0d bank %0d after a strip with flag %0d bank %0d", pose_event,
                 pose_bank, event_due[0], event_due[1]);
        failed++;
      end
      event_due = -1;
    end else if (pose_event) begin
      $display("xfm: pose event outside the end of a strip");
      failed++;
    end
    if (u_dut.take) begin
      if (u_dut.use_first) begin
        with_first++;
      end else begin
        frame_alone++;
      end
    end
    if (u_dut.strip_start) begin
      form_cycle = cycle;
    end
    if (u_dut.pub_fwd && u_dut.strip_item_r) begin
      add_span(strip_forward, cycle - form_cycle);
    end
    if (u_dut.form_done) begin
      logic any;
      any = 1'b0;
      for (int m = 0; m < 4; m++) begin
        any |= (int'(u_dut.bound[m]) > BAND);
      end
      bounds[formed]       = u_dut.bound;
      formed_cycle[formed] = cycle;
      event_due      = {30'd0, u_dut.bank_sel_r, any};
      formed++;
      if (u_dut.strip_item_r) begin
        add_span(strip_span, cycle - form_cycle);
      end
    end
  endtask

  // ==========================================================================
  // Blend item publication
  // ==========================================================================
  // A store seen at one falling edge is written at the next rising edge, so
  // a publish seen at a later falling edge must find all three items of its
  // eye recorded: the weight and the directions of references 0 and 1.
  task automatic check_blend_publish();
    for (int b = 0; b < 2; b++) begin
      for (int e = 0; e < 2; e++) begin
        if (bank_blend[b][e] && !blend_seen[b][e]) begin
          blend_seen[b][e]  = 1'b1;
          blend_cycle[b][e] = cycle;
          weight_copy[b][e] = bank[b].weight[e];
          dir_copy[b][e]    = bank[b].dir_left[2*e+:2];
          if (blend_stored[b][e] != 3'b111) begin
            $display("xfm: blend items of eye %0d in bank %0d published before they were written",
                     e, b);
            failed++;
          end
          note_span(blend[kind_of_seq[int'(bank[b].job.seq)]][e], b);
        end
      end
    end
  endtask

  task automatic record_blend_stores();
    logic b;
    int   index;
    if (!u_dut.wb_store) begin
      return;
    end
    b     = u_dut.bank_sel_r;
    index = int'(u_dut.wb_index);
    if (u_dut.wb_class == fdb_xfm_pkg::TGT_WEIGHT) begin
      blend_stored[b][index%2][0] = 1'b1;
    end else if ((u_dut.wb_class == fdb_xfm_pkg::TGT_MISC)
                 && (int'(u_dut.wb_entry) == fdb_xfm_pkg::MISC_DIR)) begin
      blend_stored[b][index/2][1+index%2] = 1'b1;
    end
  endtask

  // ==========================================================================
  // Consumer with random release delays
  // ==========================================================================
  task automatic clear_consumer();
    seen           = '0;
    forward_seen   = '0;
    reverse_seen   = '{'0, '0};
    release_wait   = '{0, 0};
    blend_seen     = '{'0, '0};
    blend_stored   = '{'{'0, '0}, '{'0, '0}};
    expected.delete();
    releases.delete();
    bounds.delete();
    formed_cycle.delete();
    strips_done.delete();
    strip_flags.delete();
    row_base       = '0;
    run_count      = 0;
    formed         = 0;
    checked        = 0;
    strip_fwd_seen = 1'b0;
    strip_rev_seen = '0;
    event_due      = -1;
    fwd_rows       = '0;
    rev_need       = '0;
  endtask

  initial
    forever begin
      @(negedge clk);
      cycle++;
      idle_cycles++;
      bank_release = '0;
      if (pose_event) begin
        pose_events++;
      end
      if (!rst_n) begin
        clear_consumer();
      end else begin
        watch_forming();
        check_blend_publish();
        record_blend_stores();
        check_strips();
        check_held();
        drive_releases();
        for (int b = 0; b < 2; b++) begin
          if (bank_forward[b] && !forward_seen[b]) begin
            forward_seen[b] = 1'b1;
          end
          for (int m = 0; m < 4; m++) begin
            if (bank_reverse[b][m] && !reverse_seen[b][m]) begin
              reverse_seen[b][m] = 1'b1;
              g_copy[b][m]       = bank[b].g;
              note_span(reverse[m], b);
            end
          end
          if (bank[b].valid && !seen[b]) begin
            seen[b] = 1'b1;
            check_bank(b);
            idle_cycles = 0;
            release_wait[b] = ($urandom_range(0, 3) == 0) ? $urandom_range(1000, 3000) :
                $urandom_range(0, 200);
          end else if (bank[b].valid && seen[b]
                       && (strips_done[int'(bank[b].job.seq)] == int'(bank[b].job.strips))) begin
            if (release_wait[b] == 0) begin
              if (bank[b].pose_flag != strip_flags[int'(bank[b].job.seq)]) begin
                $display("xfm: bank %0d pose flag %0d, its strips %0d", b, bank[b].pose_flag,
                         strip_flags[int'(bank[b].job.seq)]);
                failed++;
              end
              bank_release[b] = 1'b1;
              seen[b]         = 1'b0;
              forward_seen[b] = 1'b0;
              reverse_seen[b] = '0;
              blend_seen[b]   = '0;
              blend_stored[b] = '{'0, '0};
              outstanding--;
              idle_cycles = 0;
            end else begin
              release_wait[b] = release_wait[b] - 1;
            end
          end
        end
      end
      if (idle_cycles > WATCHDOG) begin
        $display("xfm: watchdog, no bank completed for %0d cycles", WATCHDOG);
        $fatal(1);
      end
    end

  // ==========================================================================
  // Pose stream
  // ==========================================================================
  typedef struct {
    int index;
    int strips;
  } pose_job_t;

  pose_job_t pose_jobs [$];
  int        granted   [2];
  int        returned  [2];

  initial
    forever begin
      @(negedge clk);
      if (!rst_n) begin
        returned = '{0, 0};
      end else begin
        for (int r = 0; r < 2; r++) begin
          if (pose_free[r]) begin
            returned[r]++;
          end
        end
      end
    end

  function automatic int credits(input logic r);
    return POSE_BUF_ENTRIES - granted[r] + returned[r];
  endfunction

  task automatic send_burst(input int index, input int r, input int first, input int count);
    logic error;
    error = xfm_pose_failed(index, r, first / BURST) != 0;
    for (int k = first; k < first + count; k++) begin
      for (int beat = 0; beat < POSE_ENTRY_BEATS; beat++) begin
        if (!rst_n) begin
          return;
        end
        pose_valid = 1'b1;
        pose_ref   = 1'(r);
        pose_beat  = 1'(beat);
        pose_err   = error;
        for (int w = 0; w < 8; w++) begin
          pose_data[32*w+:32] = xfm_pose_word(index, r, k, 8 * beat + w);
        end
        if (error) begin
          pose_data = {AXI_DATA_BITS / 32{32'hdead_beef}};
        end
        @(negedge clk);
        pose_valid = 1'b0;
        repeat ($urandom_range(0, 3) == 0 ? $urandom_range(1, 6) : 0) @(negedge clk);
      end
    end
    failed_entries += error ? count : 0;
  endtask

  initial begin
    int sent [2];
    int turn;
    int size;
    pose_valid = 1'b0;
    pose_ref   = 1'b0;
    pose_beat  = 1'b0;
    pose_err   = 1'b0;
    pose_data  = '0;
    forever begin
      @(negedge clk);
      if (!rst_n) begin
        pose_jobs.delete();
        granted = '{0, 0};
        continue;
      end
      if (pose_jobs.size() == 0) begin
        continue;
      end
      sent = '{0, 0};
      turn = 0;
      repeat ($urandom_range(50, 600)) @(negedge clk);
      while (rst_n && ((sent[0] < pose_jobs[0].strips) || (sent[1] < pose_jobs[0].strips))) begin
        if (sent[turn] >= pose_jobs[0].strips) begin
          turn = 1 - turn;
        end
        size = pose_jobs[0].strips - sent[turn];
        size = (size > BURST) ? BURST : size;
        while (rst_n && (credits(1'(turn)) < size)) begin
          @(negedge clk);
        end
        if (!rst_n) begin
          break;
        end
        granted[turn] += size;
        send_burst(pose_jobs[0].index, turn, sent[turn], size);
        sent[turn] += size;
        turn = 1 - turn;

        // Late second bursts leave the generator idle between two strips of
        // a frame, where it takes the next job.
        if ((sent[0] == BURST) && (sent[1] == BURST) && (pose_jobs[0].strips > BURST)) begin
          repeat (12000) @(negedge clk);
        end
      end
      if (rst_n) begin
        void'(pose_jobs.pop_front());
      end
    end
  end

  // ==========================================================================
  // Job driver
  // ==========================================================================
  task automatic note_take(input int index, input int seq);
    int rows;
    int count;
    if (expected.size() > formed - checked) begin
      interleaved++;
    end
    take_cycle[seq]  = cycle;
    take_run[seq]    = run_count;
    kind_of_seq[seq] = !u_dut.use_first ? 0 : (job.strip_en ? 2 : 1);
    rows            = int'(job.height);
    count           = int'(job.strips);
    strips_done[seq] = 0;
    strip_flags[seq] = 1'b0;
    for (int k = 0; k < count; k++) begin
      strip_rec_t rec;
      rec.index  = index;
      rec.seq    = seq;
      rec.number = k;
      rec.strips = count;
      if (k == count - 1) begin
        rec.last_row = row_base + ROW_BITS'(rows - 1);
      end else begin
        rec.last_row = row_base + ROW_BITS'(((k + 1) << job.strip_log2) - 1);
      end
      expected.push_back(rec);
    end
    row_base  = row_base + ROW_BITS'(rows);
    run_count = run_count + count;
    if (job.strip_en) begin
      pose_jobs.push_back('{index: index, strips: count});
    end
  endtask

  task automatic send(input int index, input int seq);
    repeat ($urandom_range(0, 3) == 0 ? 0 : $urandom_range(1, 40)) @(negedge clk);
    job_valid        = 1'b1;
    job              = make_job(index, SEQ_BITS'(seq));
    job_of_seq[seq]  = index;
    sent_of_seq[seq] = job;
    outstanding++;
    do begin
      @(posedge clk);
    end while (!job_take);
    note_take(index, seq);
    @(negedge clk);
    job_valid = 1'b0;
    job       = make_job(0, '1);
  endtask

  initial begin
    cycle          = 0;
    passed         = 0;
    failed         = 0;
    outstanding    = 0;
    latency        = '{default: empty_span()};
    reverse        = '{default: empty_span()};
    blend          = '{default: '{default: empty_span()}};
    first_forward  = '{default: empty_span()};
    first_reverse  = '{default: '{default: empty_span()}};
    strip_span     = empty_span();
    strip_forward  = empty_span();
    pose_events    = 0;
    flagged_strips = 0;
    strips_checked = 0;
    failed_entries = 0;
    interleaved    = 0;
    with_first     = 0;
    frame_alone    = 0;
    job_valid      = 1'b0;
    bank_release   = '0;
    rst_n          = 1'b0;
    num_jobs       = xfm_setup(DEPTH_BITS, BAND);
    job            = make_job(0, '0);
    clear_consumer();
    repeat (4) @(negedge clk);
    rst_n = 1'b1;

    // jobs before the reset, the last one interrupted
    for (int n = 0; n <= RESET_JOB; n++) begin
      send(n, n);
    end
    repeat (RESET_DELAY) @(negedge clk);
    if (u_dut.state_r == u_dut.ST_IDLE) begin
      $display("xfm: generator idle when the reset was meant to hit it");
      failed++;
    end

    // reset in mid-job with the next job already waiting
    rst_n     = 1'b0;
    job_valid = 1'b1;
    job       = make_job(RESET_JOB, '0);
    job_of_seq.delete();
    sent_of_seq.delete();
    take_cycle.delete();
    take_run.delete();
    job_of_seq[0]  = RESET_JOB;
    sent_of_seq[0] = job;
    outstanding    = 1;
    repeat (3) begin
      @(posedge clk);
      if (job_take) begin
        $display("xfm: job taken during reset");
        failed++;
      end
      @(negedge clk);
      if (bank[0].valid || bank[1].valid || (bank_loaded != '0) || (bank_forward != '0) ||
          (bank_reverse != '0) || (bank_blend != '0) || (pose_free != '0)) begin
        $display("xfm: bank still valid, loaded or published during reset");
        failed++;
      end
      for (int r = 0; r < 2; r++) begin
        for (int s = 0; s < STRIP_SLOTS; s++) begin
          if (strip[r][s].fwd_valid || (strip[r][s].rev_valid != '0)) begin
            $display("xfm: strip slot still valid during reset");
            failed++;
          end
        end
      end
    end
    rst_n = 1'b1;
    @(posedge clk);
    if (!job_take) begin
      $display("xfm: job not taken in the first cycle after reset");
      failed++;
    end
    note_take(RESET_JOB, 0);
    @(negedge clk);
    job_valid = 1'b0;

    for (int n = RESET_JOB + 1; n < num_jobs; n++) begin
      send(n, n - RESET_JOB);
    end
    while (outstanding > 0) begin
      @(negedge clk);
    end
    repeat (20) @(negedge clk);

    if (pose_events != flagged_strips) begin
      $display("xfm: %0d pose events for %0d flagged strips", pose_events, flagged_strips);
      failed++;
    end
    if (failed_entries == 0) begin
      $display("xfm: no failed pose entry was sent");
      failed++;
    end
    if (interleaved == 0 || frame_alone == 0 || with_first == 0) begin
      $display("xfm: no job was taken between two strips of the job before");
      failed++;
    end
    xfm_report();
    $display("xfm: %0d strips checked, %0d flagged, %0d failed entries sent, %0d takes between strips",
             strips_checked, flagged_strips, failed_entries, interleaved);
    $display("xfm: %0d jobs taken with their first strip, %0d with the frame part alone",
             with_first, frame_alone);
    for (int k = 0; k < 3; k++) begin
      report_span(latency[k], $sformatf("cycles from take to bank valid, %s", KIND_NAME[k]));
      for (int e = 0; e < 2; e++) begin
        report_span(blend[k][e], $sformatf("cycles from take to blend items of eye %0d, %s", e,
                                           KIND_NAME[k]));
      end
    end
    for (int on = 0; on < 2; on++) begin
      report_span(first_forward[on], $sformatf("cycles from take to first strip forward maps, %s",
                                               STRIPS_NAME[on]));
      for (int m = 0; m < 4; m++) begin
        report_span(first_reverse[on][m], $sformatf(
                    "cycles from take to first strip reverse map %0d, %s", m, STRIPS_NAME[on]));
      end
    end
    report_span(strip_forward, "cycles from strip start to its forward maps");
    report_span(strip_span, "cycles per strip");
    for (int m = 0; m < 4; m++) begin
      report_span(reverse[m], $sformatf("cycles from take to g for reverse warper %0d", m));
    end
    if (xfm_failures() != 0 && failed == 0) begin
      failed++;
    end
    $display("xfm: DEPTH_BITS %0d BAND %0d: %0d passed, %0d failed", DEPTH_BITS, BAND, passed,
             failed);
    if (failed != 0) begin
      $fatal(1);
    end
    $finish;
  end

endmodule
