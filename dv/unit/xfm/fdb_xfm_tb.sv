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
  import "DPI-C" function void xfm_report();
  import "DPI-C" function int xfm_failures();

  localparam int WATCHDOG    = 20000;
  localparam int RESET_JOB   = 4;
  localparam int RESET_DELAY = 700;

  logic        clk;
  logic        rst_n;
  logic        job_valid;
  job_t        job;
  logic        job_take;
  bank_t [1:0] bank;
  logic  [1:0] bank_loaded;
  logic  [1:0] bank_forward;
  logic  [1:0][3:0] bank_reverse;
  logic  [1:0][1:0] bank_blend;
  logic  [1:0] bank_release;
  logic        pose_event;
  logic        pose_bank;
  logic        busy;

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
      .o_busy        (busy)
  );

  initial clk = 1'b0;
  always #5 clk = !clk;

  // Busy from a take until its bank is valid
  a_busy_after_take : assert property (@(posedge clk) disable iff (!rst_n) job_take |=> busy)
    else $error("generator not busy after a take");
  a_busy_ends_valid : assert property (@(posedge clk) disable iff (!rst_n)
    $fell(busy) |-> (bank[0].valid || bank[1].valid))
    else $error("generator went idle with no valid bank");

  // Loaded from the take, forward maps before the whole bank
  a_loaded_after_take : assert property (@(posedge clk) disable iff (!rst_n)
    job_take |=> bank_loaded[$past(job.seq[0])])
    else $error("bank not loaded after a take");
  a_forward_loaded : assert property (@(posedge clk) disable iff (!rst_n)
    ((bank_forward & ~bank_loaded) == '0) && ((valid_bits() & ~bank_forward) == '0))
    else $error("forward maps without a loaded bank, or a valid bank without them");
  for (genvar b = 0; b < 2; b++) begin : g_reverse
    a_reverse_loaded : assert property (@(posedge clk) disable iff (!rst_n)
      ((bank_reverse[b] == '0) || bank_loaded[b]) && (!bank[b].valid || (bank_reverse[b] == '1)))
      else $error("reverse maps without a loaded bank, or a valid bank without them");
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

  int         num_jobs;
  int         cycle;
  int         idle_cycles;
  int         passed;
  int         failed;
  int         outstanding;
  int         job_of_seq    [int];
  job_t       sent_of_seq   [int];
  int         take_cycle    [int];
  span_t      latency;
  int         pose_events;
  int         pose_banks;
  logic [1:0] seen;
  logic [1:0] forward_seen;
  map_t [3:0] forward_copy  [2];
  span_t      forward;
  logic [3:0] reverse_seen  [2];
  map_t       reverse_copy  [2][4];
  qconst_t    qc_copy       [2][4];
  g_t         g_copy        [2][4];
  span_t      reverse       [4];
  int         release_wait  [2];
  logic [1:0] blend_seen    [2];
  int         blend_cycle   [2][2];
  logic [2:0] blend_stored  [2][2];
  weight_t    weight_copy   [2][2];
  logic [1:0] dir_copy      [2][2];
  span_t      blend         [2];

  // Adds the cycles since the take of the job in bank b, when that take was seen
  task automatic note_span(inout span_t span, input int b);
    int seq;
    int taken;
    seq = int'(bank[b].job.seq);
    if (take_cycle.exists(seq)) begin
      taken = cycle - take_cycle[seq];
      span.min = (taken < span.min) ? taken : span.min;
      span.max = (taken > span.max) ? taken : span.max;
      span.sum += taken;
      span.count++;
    end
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
      $display("xfm: cycles per job from take to %s: min %0d max %0d mean %0d", step, span.min,
               span.max, span.sum / span.count);
    end
  endtask

  function automatic logic [1:0] valid_bits();
    return {bank[1].valid, bank[0].valid};
  endfunction

  function automatic job_t make_job(input int index, input logic [SEQ_BITS-1:0] seq);
    job_t j;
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
    return j;
  endfunction

  // ==========================================================================
  // Bank check
  // ==========================================================================
  task automatic check_bank(input int b);
    int seq;
    int index;
    int errors;
    int dir;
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
    if (!forward_seen[b]) begin
      $display("xfm: job %0d valid before its forward maps were published", index);
      errors++;
    end else if (bank[b].fwd != forward_copy[b]) begin
      $display("xfm: job %0d forward maps changed after they were published", index);
      errors++;
    end
    for (int m = 0; m < 4; m++) begin
      if (!reverse_seen[b][m]) begin
        $display("xfm: job %0d valid before reverse map %0d was published", index, m);
        errors++;
      end else if ((bank[b].rev[m] != reverse_copy[b][m]) || (bank[b].qc[m] != qc_copy[b][m])
                   || (bank[b].g != g_copy[b][m])) begin
        $display("xfm: job %0d reverse map %0d changed after it was published", index, m);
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
    for (int m = 0; m < 4; m++) begin
      for (int k = 0; k < 9; k++) begin
        xfm_put_entry(0, m, k, longint'(bank[b].fwd[m].h0[k]));
        xfm_put_entry(1, m, k, longint'(bank[b].fwd[m].h1[k]));
        xfm_put_entry(2, m, k, longint'(bank[b].rev[m].h0[k]));
        xfm_put_entry(3, m, k, longint'(bank[b].rev[m].h1[k]));
      end
      xfm_put_entry(4, m, 0, longint'(bank[b].qc[m].c0));
      xfm_put_entry(5, m, 0, longint'(bank[b].qc[m].c1));
    end
    dir = int'(bank[b].dir_left);
    xfm_put_misc(longint'(bank[b].g), int'(bank[b].weight[0]), int'(bank[b].weight[1]), dir,
                 int'(bank[b].bound[0]), int'(bank[b].bound[1]), int'(bank[b].bound[2]),
                 int'(bank[b].bound[3]), int'(bank[b].pose_flag));
    errors += xfm_check(index);
    if (bank[b].pose_flag) begin
      pose_banks++;
      if (!(pose_event && (pose_bank == 1'(b)))) begin
        $display("xfm: job %0d flagged without a pose event", index);
        errors++;
      end
    end else if (pose_event && (pose_bank == 1'(b))) begin
      $display("xfm: job %0d pose event without the flag", index);
      errors++;
    end
    if (errors == 0) begin
      passed++;
    end else begin
      failed++;
    end
    note_span(latency, b);
    outstanding--;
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
          note_span(blend[e], b);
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
        seen         = '0;
        forward_seen = '0;
        reverse_seen = '{'0, '0};
        release_wait = '{0, 0};
        blend_seen   = '{'0, '0};
        blend_stored = '{'{'0, '0}, '{'0, '0}};
      end else begin
        check_blend_publish();
        record_blend_stores();
        for (int b = 0; b < 2; b++) begin
          if (bank_forward[b] && !forward_seen[b]) begin
            forward_seen[b] = 1'b1;
            forward_copy[b] = bank[b].fwd;
            note_span(forward, b);
          end
          for (int m = 0; m < 4; m++) begin
            if (bank_reverse[b][m] && !reverse_seen[b][m]) begin
              reverse_seen[b][m] = 1'b1;
              reverse_copy[b][m] = bank[b].rev[m];
              qc_copy[b][m]      = bank[b].qc[m];
              g_copy[b][m]       = bank[b].g;
              note_span(reverse[m], b);
            end
          end
          if (bank[b].valid && !seen[b]) begin
            seen[b] = 1'b1;
            check_bank(b);
            idle_cycles = 0;
            release_wait[b] = ($urandom_range(0, 3) == 0) ? $urandom_range(3000, 6000) :
                $urandom_range(0, 200);
          end else if (bank[b].valid && seen[b]) begin
            if (release_wait[b] == 0) begin
              bank_release[b] = 1'b1;
              seen[b]         = 1'b0;
              forward_seen[b] = 1'b0;
              reverse_seen[b] = '0;
              blend_seen[b]   = '0;
              blend_stored[b] = '{'0, '0};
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
  // Job driver
  // ==========================================================================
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
    take_cycle[seq] = cycle;
    @(negedge clk);
    job_valid = 1'b0;
    job       = make_job(0, '1);
  endtask

  initial begin
    cycle         = 0;
    passed        = 0;
    failed        = 0;
    outstanding   = 0;
    latency       = empty_span();
    forward       = empty_span();
    reverse       = '{default: empty_span()};
    blend         = '{default: empty_span()};
    pose_events   = 0;
    pose_banks    = 0;
    job_valid     = 1'b0;
    bank_release  = '0;
    rst_n         = 1'b0;
    num_jobs      = xfm_setup(DEPTH_BITS, BAND);
    job           = make_job(0, '0);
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
          (bank_reverse != '0) || (bank_blend != '0)) begin
        $display("xfm: bank still valid, loaded or published during reset");
        failed++;
      end
    end
    rst_n = 1'b1;
    @(posedge clk);
    if (!job_take) begin
      $display("xfm: job not taken in the first cycle after reset");
      failed++;
    end
    take_cycle[0] = cycle;
    @(negedge clk);
    job_valid = 1'b0;

    for (int n = RESET_JOB + 1; n < num_jobs; n++) begin
      send(n, n - RESET_JOB);
    end
    while (outstanding > 0) begin
      @(negedge clk);
    end
    repeat (20) @(negedge clk);

    if (pose_events != pose_banks) begin
      $display("xfm: %0d pose events for %0d flagged banks", pose_events, pose_banks);
      failed++;
    end
    xfm_report();
    report_span(latency, "valid");
    report_span(forward, "forward maps");
    for (int m = 0; m < 4; m++) begin
      report_span(reverse[m], $sformatf("reverse map %0d", m));
    end
    for (int e = 0; e < 2; e++) begin
      report_span(blend[e], $sformatf("blend items of eye %0d", e));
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
