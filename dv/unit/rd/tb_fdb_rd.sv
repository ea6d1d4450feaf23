// ============================================================================
// tb_fdb_rd.sv : read engine unit testbench
// ============================================================================

module tb_fdb_rd;
  import fdb_pkg::*;
  import tb_rd_pkg::*;

  localparam int WATCHDOG_IDLE = 40000;
  localparam int MIN_REVERSED_RUN = 8;
  localparam int LONG_STALL = 300;
  localparam int NS_MAX = MAX_HEIGHT / STRIP_MIN;

  // ==========================================================================
  // Clock, reset and session settings
  // ==========================================================================
  logic clk;
  logic rst_n;

  initial begin
    clk   = 1'b0;
    rst_n = 1'b0;
    forever #1 clk = ~clk;
  end

  int lat_min;
  int lat_max;
  int arready_pct;
  int gap_pct;
  int err_pct;
  int err_knot_pct;
  int err_pose_pct;
  order_e order;
  bit err_multi;
  int hold_per_mille;
  int hold_max;
  longint slow_addr;
  int slow_latency;
  int dep_ready_pct;
  int tex_free_pct;
  int isp_gap_min;
  int isp_gap_max;
  int bank_delay_max;
  bit isp_all_ready;
  bit preload_banks;
  logic [1:0][SEQ_BITS-1:0] isp_base;

  int fails;
  int checks;
  longint cycle;

  task automatic check(input bit condition, input string message);
    checks++;
    if (!condition) begin
      fails++;
      if (fails <= 20) begin
        $display("FAIL cycle %0d: %s", cycle, message);
      end
    end
  endtask

  function automatic int pick(int lo, int hi);
    return lo + int'($urandom % 32'(hi - lo + 1));
  endfunction

  // ==========================================================================
  // Device under test
  // ==========================================================================
  bank_t   [              1:0]                    bank;
  logic    [              1:0]                    isp_started;
  logic    [              1:0][     SEQ_BITS-1:0] isp_frame;
  logic    [              1:0][             15:0] isp_rows;
  logic                                           arvalid;
  logic                                           arready;
  logic    [   RD_ID_BITS-1:0]                    arid;
  logic    [AXI_ADDR_BITS-1:0]                    araddr;
  logic    [ AXI_LEN_BITS-1:0]                    arlen;
  logic    [              2:0]                    arsize;
  logic    [              1:0]                    arburst;
  logic                                           rvalid;
  logic                                           rready;
  logic    [   RD_ID_BITS-1:0]                    rid;
  logic    [AXI_DATA_BITS-1:0]                    rdata;
  logic    [              1:0]                    rresp;
  logic                                           rlast;
  logic    [              3:0]                    dep_valid;
  logic    [              3:0]                    dep_ready;
  logic    [              3:0][   DWORD_BITS-1:0] dep_data;
  logic    [              1:0]                    tex_wvalid;
  tex_wr_t [              1:0]                    tex_wr;
  logic    [              1:0][     ROW_BITS-1:0] tex_rows;
  logic    [              1:0][    CROW_BITS-1:0] tex_crows;
  logic    [              1:0][     ROW_BITS-1:0] tex_lfree;
  logic    [              1:0][    CROW_BITS-1:0] tex_cfree;
  logic    [              1:0]                    mesh_valid;
  logic    [              1:0][AXI_DATA_BITS-1:0] mesh_data;
  logic    [              1:0][KNOT_ROW_BITS-1:0] mesh_free;
  logic                                           pose_valid;
  logic                                           pose_ref;
  logic                                           pose_beat;
  logic    [AXI_DATA_BITS-1:0]                    pose_data;
  logic                                           pose_err;
  logic    [              1:0]                    pose_free;

  // Free limits as unwrapped counts, for the checks
  longint                                         tex_llimit  [2];
  longint                                         tex_climit  [2];
  longint                                         mesh_limit  [2];
  logic                                           rd_err;
  logic                                           rd_err_bank;
  logic                                           busy;
  logic    [              8:0][     SEQ_BITS-1:0] stream_frames;
  int                                             outstanding;
  int                                             slave_fails;

  fdb_rd u_dut (
      .i_clk        (clk),
      .i_rst_n      (rst_n),
      .i_bank       (bank),
      .i_isp_started(isp_started),
      .i_isp_frame  (isp_frame),
      .i_isp_rows   (isp_rows),
      .o_rd_arvalid (arvalid),
      .i_rd_arready (arready),
      .o_rd_arid    (arid),
      .o_rd_araddr  (araddr),
      .o_rd_arlen   (arlen),
      .o_rd_arsize  (arsize),
      .o_rd_arburst (arburst),
      .i_rd_rvalid  (rvalid),
      .o_rd_rready  (rready),
      .i_rd_rid     (rid),
      .i_rd_rdata   (rdata),
      .i_rd_rresp   (rresp),
      .i_rd_rlast   (rlast),
      .o_dep_valid  (dep_valid),
      .i_dep_ready  (dep_ready),
      .o_dep_data   (dep_data),
      .o_tex_wvalid (tex_wvalid),
      .o_tex_wr     (tex_wr),
      .o_tex_rows   (tex_rows),
      .o_tex_crows  (tex_crows),
      .i_tex_lfree  (tex_lfree),
      .i_tex_cfree  (tex_cfree),
      .o_mesh_valid (mesh_valid),
      .o_mesh_data  (mesh_data),
      .i_mesh_free  (mesh_free),
      .o_pose_valid (pose_valid),
      .o_pose_ref   (pose_ref),
      .o_pose_beat  (pose_beat),
      .o_pose_data  (pose_data),
      .o_pose_err   (pose_err),
      .i_pose_free  (pose_free),
      .o_rd_err     (rd_err),
      .o_rd_err_bank(rd_err_bank),
      .o_busy       (busy),
      .o_stream_frames(stream_frames)
  );

  tb_rd_slave u_slave (
      .i_clk           (clk),
      .i_rst_n         (rst_n),
      .i_lat_min       (lat_min),
      .i_lat_max       (lat_max),
      .i_arready_pct   (arready_pct),
      .i_gap_pct       (gap_pct),
      .i_err_pct       (err_pct),
      .i_err_knot_pct  (err_knot_pct),
      .i_err_pose_pct  (err_pose_pct),
      .i_order         (order),
      .i_err_multi     (err_multi),
      .i_hold_per_mille(hold_per_mille),
      .i_hold_max      (hold_max),
      .i_slow_addr     (slow_addr),
      .i_slow_latency  (slow_latency),
      .i_arvalid       (arvalid),
      .o_arready       (arready),
      .i_arid          (arid),
      .i_araddr        (araddr),
      .i_arlen         (arlen),
      .o_rvalid        (rvalid),
      .i_rready        (rready),
      .o_rid           (rid),
      .o_rdata         (rdata),
      .o_rresp         (rresp),
      .o_rlast         (rlast),
      .o_outstanding   (outstanding),
      .o_fails         (slave_fails)
  );

  // ==========================================================================
  // Expected data
  // ==========================================================================
  function automatic logic [TWORD_BITS-1:0] tex_expected(int job, int plane, int row, int word);
    logic   [TWORD_BITS-1:0] data;
    longint                  address;
    address = beat_addr(job, plane, row, word);
    data    = '0;
    if (!err_burst.exists(address & ~longint'(255))) begin
      for (int i = 0; i < WORD_PIX; i++) begin
        data[i*PIX_BITS+:PIX_BITS] = mem_word(address + longint'(2 * i)) [PIX_BITS-1:0];
      end
    end
    return data;
  endfunction

  function automatic logic [AXI_DATA_BITS-1:0] mesh_expected(int job, int plane, int row, int beat);
    logic   [AXI_DATA_BITS-1:0] data;
    longint                     address;
    address = beat_addr(job, plane, row, beat);
    data    = '0;
    if (!err_burst.exists(address & ~longint'(255))) begin
      for (int i = 0; i < 16; i++) begin
        data[16*i+:16] = mem_word(address + longint'(2 * i));
      end
    end
    return data;
  endfunction

  function automatic logic [DWORD_BITS-1:0] dep_expected(int job, int plane, int row, int word);
    logic   [DWORD_BITS-1:0] data;
    longint                  address;
    address = beat_addr(job, plane, row, word);
    data    = '0;
    if (!err_burst.exists(address & ~longint'(255))) begin
      for (int i = 0; i < WORD_PIX; i++) begin
        data[i*DEPTH_BITS+:DEPTH_BITS] = mem_word(address + longint'(2 * i)) [DEPTH_BITS-1:0];
      end
    end
    return data;
  endfunction

  // ==========================================================================
  // Job completion
  // ==========================================================================
  int dep_done[MAX_JOBS];
  int tex_done[MAX_JOBS];
  int mesh_done[MAX_JOBS];
  int pose_done[MAX_JOBS];
  bit released[MAX_JOBS];
  int next_job[2];
  int load_wait[2];

  // As at the top level, a bank is also held until the pose stream has
  // passed its frame, which it does at once for a job without strips.
  function automatic bit job_complete(int job);
    return (dep_done[job] == 4) && (tex_done[job] == 4) && (mesh_done[job] == 2) &&
           (pose_done[job] == 2) && (int'(stream_frames[8]) > job);
  endfunction

  function automatic bank_t make_bank(int job);
    bank_t b;
    b = '0;
    b.valid = 1'b1;
    b.job.seq = SEQ_BITS'(job);
    b.job.width = DIM_BITS'(job_width[job]);
    b.job.height = DIM_BITS'(job_height[job]);
    b.job.mesh_en = job_mesh[job];
    b.job.out_width = DIM_BITS'(job_out_width[job]);
    b.job.out_height = DIM_BITS'(job_out_height[job]);
    b.job.strip_en = job_strips[job] != 0;
    b.job.strips = STRIP_IDX_BITS'((job_strips[job] != 0) ? job_strips[job] : 1);
    b.job.strip_log2 = STRIP_LOG2_BITS'((job_strips[job] != 0) ? STRIP_MIN_LOG2 : Y_BITS);
    for (int r = 0; r < 2; r++) begin
      b.job.pose_addr[r] = AXI_ADDR_BITS'(job_pose[job][r]);
    end
    for (int r = 0; r < 2; r++) begin
      b.job.isp_frame[r] = SEQ_BITS'(job_isp[job][r]);
    end
    for (int p = 0; p < REF_PLANES; p++) begin
      b.job.plane[p].addr   = AXI_ADDR_BITS'(job_base[job][p]);
      b.job.plane[p].stride = 32'(job_stride[job][p]);
    end
    for (int e = 0; e < 2; e++) begin
      b.job.plane[int'(PLANE_E0_M)+e].addr   = AXI_ADDR_BITS'(job_base[job][REF_PLANES+e]);
      b.job.plane[int'(PLANE_E0_M)+e].stride = 32'(job_stride[job][REF_PLANES+e]);
    end
    return b;
  endfunction

  // ==========================================================================
  // Table banks
  // ==========================================================================
  // Bank b takes jobs b, b+2, ... once the job before it in the bank is
  // complete at every consumer, after a random delay.
  always @(posedge clk) begin
    if (!rst_n) begin
      for (int j = 0; j < MAX_JOBS; j++) begin
        released[j] = 1'b0;
      end
      for (int b = 0; b < 2; b++) begin
        load_wait[b] = pick(0, bank_delay_max);
        if (preload_banks && b < job_count) begin
          bank[b] <= make_bank(b);
          next_job[b] = b + 2;
        end else begin
          bank[b] <= '0;
          next_job[b] = b;
        end
      end
    end else begin
      for (int b = 0; b < 2; b++) begin
        if (bank[b].valid) begin
          if (job_complete(int'(bank[b].job.seq))) begin
            released[int'(bank[b].job.seq)] = 1'b1;
            bank[b].valid <= 1'b0;
            load_wait[b] = pick(0, bank_delay_max);
          end
        end else if (next_job[b] < job_count) begin
          if (load_wait[b] > 0) begin
            load_wait[b]--;
          end else if (next_job[b] < 2 || released[next_job[b]-2]) begin
            bank[b] <= make_bank(next_job[b]);
            next_job[b] = next_job[b] + 2;
          end
        end
      end
    end
  end

  // ==========================================================================
  // ISP row counters
  // ==========================================================================
  int isp_job  [2];
  int isp_timer[2];

  always @(posedge clk) begin
    if (!rst_n) begin
      for (int r = 0; r < 2; r++) begin
        isp_timer[r] = pick(isp_gap_min, isp_gap_max);
        if (isp_all_ready) begin
          isp_job[r] = job_count;
          isp_started[r] <= 1'b1;
          isp_frame[r]   <= isp_base[r] + SEQ_BITS'(job_count);
          isp_rows[r]    <= '0;
        end else begin
          isp_job[r] = -1;
          isp_started[r] <= 1'b0;
          isp_frame[r]   <= '0;
          isp_rows[r]    <= '0;
        end
      end
    end else begin
      for (int r = 0; r < 2; r++) begin
        if (isp_timer[r] > 0) begin
          isp_timer[r]--;
        end else begin
          isp_timer[r] = pick(isp_gap_min, isp_gap_max);
          if (isp_job[r] < 0) begin
            isp_job[r] = 0;
            isp_started[r] <= 1'b1;
            isp_frame[r]   <= isp_base[r];
            isp_rows[r]    <= '0;
          end else if (isp_job[r] < job_count && int'(isp_rows[r]) < job_height[isp_job[r]]) begin
            isp_rows[r] <= isp_rows[r] + 1'b1;
          end else if (isp_job[r] < job_count) begin
            isp_job[r]++;
            isp_frame[r] <= isp_frame[r] + 1'b1;
            isp_rows[r]  <= '0;
          end
        end
      end
    end
  end

  function automatic bit row_ready(int job, int plane, int row);
    int          r;
    int          need;
    logic [15:0] ahead;
    r     = plane / 3;
    need  = (plane % 3 == 1) ? 2 * row + 1 : row;
    ahead = isp_frame[r] - SEQ_BITS'(job_isp[job][r]);
    return isp_started[r] && ((!ahead[15] && ahead != 0) || (ahead == 0 && int'(isp_rows[r]) > need));
  endfunction

  // ==========================================================================
  // Read address checks
  // ==========================================================================
  bit     requested      [longint];
  int     bursts;
  longint at_free_limit;
  longint at_mesh_limit;
  longint first_ar_cycle;

  always @(posedge clk) begin
    if (!rst_n) begin
      requested.delete();
      bursts         = 0;
      at_free_limit  = 0;
      at_mesh_limit  = 0;
      first_ar_cycle = -1;
    end else if (arvalid) begin
      int job, plane, row, column;
      bit found;
      found = decode(longint'(araddr), job, plane, row, column);
      if (first_ar_cycle < 0) begin
        first_ar_cycle = cycle;
      end
      check(found, $sformatf("AR address %h outside every plane", araddr));
      if (found && plane >= POSE_PLANE) begin
        pose_request(plane - POSE_PLANE, job, row, column);
      end else if (found) begin
        check(column % 256 == 0, $sformatf("AR %h not on a 256-byte boundary", araddr));
        if (plane >= REF_PLANES) begin
          check(arlen == 8'd7 || column + (int'(arlen) + 1) * 32 == row_bytes(job, plane),
                $sformatf("AR %h length %0d not a full burst or a knot row tail", araddr, arlen));
        end else begin
          check(arlen == 8'd7 || (arlen == 8'd3 && column + 128 == 2 * job_width[job]), $sformatf(
                "AR %h length %0d not a full burst or a row tail", araddr, arlen));
        end
        check(column + (int'(arlen) + 1) * 32 <= row_bytes(job, plane), $sformatf(
              "AR %h reads past the row", araddr));
        if (plane >= REF_PLANES) begin
          longint run;
          run = longint'(row);
          for (int j = 0; j < job; j++) begin
            run += longint'(plane_rows(j, plane));
          end
          check(run < mesh_limit[plane-REF_PLANES], $sformatf(
                "AR %h knot row %0d at free limit %0d", araddr, run, mesh_limit[plane-REF_PLANES]));
          if (run == mesh_limit[plane-REF_PLANES] - 1) begin
            at_mesh_limit++;
          end
        end else if (plane % 3 != 2) begin
          longint run;
          longint free_row;
          run = longint'(row);
          for (int j = 0; j < job; j++) begin
            run += longint'(plane_rows(j, plane));
          end
          free_row = (plane % 3 == 1) ? tex_climit[plane/3] : tex_llimit[plane/3];
          check(run < free_row, $sformatf(
                "AR %h texture row %0d at free limit %0d", araddr, run, free_row));
          if (run == free_row - 1) begin
            at_free_limit++;
          end
        end
        if (plane < REF_PLANES) begin
          check(
              row_ready(job, plane, row), $sformatf(
              "AR %h job %0d plane %0d row %0d before the ISP row is ready", araddr, job, plane, row
              ));
        end
      end
      check(arsize == AXI_SIZE_32B && arburst == AXI_BURST_INCR, "AR size or burst type");
      check(busy, "AR issued while not busy");
      if (arready) begin
        check(!requested.exists(longint'(araddr)), $sformatf("AR %h requested twice", araddr));
        requested[longint'(araddr)] = 1'b1;
        bursts++;
      end
    end
  end

  // ==========================================================================
  // AXI address rules and bursts in flight
  // ==========================================================================
  // A burst is in flight from its address handshake until its last beat
  // reaches the destination, which for depth means both eyes' consumers.
  logic                     ar_held;
  logic [AXI_ADDR_BITS-1:0] held_addr;
  logic [   RD_ID_BITS-1:0] held_id;
  logic [ AXI_LEN_BITS-1:0] held_len;
  int                       burst_beats      [longint];
  int                       burst_left       [longint];
  int                       bursts_in_flight;
  int                       peak_bursts;
  int                       peak_ids;

  always @(posedge clk) begin
    if (!rst_n) begin
      ar_held = 1'b0;
      burst_beats.delete();
      burst_left.delete();
      bursts_in_flight = 0;
      peak_bursts      = 0;
      peak_ids         = 0;
    end else begin
      if (ar_held) begin
        check(arvalid && araddr == held_addr && arid == held_id && arlen == held_len, $sformatf(
              "AR %h dropped or changed before ARREADY", held_addr));
      end
      if (arvalid) begin
        check(araddr[7:0] == 8'd0, $sformatf("AR %h not aligned to 256 bytes", araddr));
        check(int'(arlen) < BURST_BEATS, $sformatf("AR %h length %0d above 256 bytes", araddr, arlen
              ));
        check(int'(araddr[11:0]) + (int'(arlen) + 1) * 32 <= 4096, $sformatf(
              "AR %h length %0d crosses a 4 KB line", araddr, arlen));
      end
      ar_held   = arvalid && !arready;
      held_addr = araddr;
      held_id   = arid;
      held_len  = arlen;

      if (arvalid && arready) begin
        int job, plane, row, column;
        int copies;
        copies = (decode(longint'(araddr), job, plane, row, column) && plane < REF_PLANES &&
                  plane % 3 == 2) ? 2 : 1;
        burst_beats[longint'(araddr)] = int'(arlen) + 1;
        burst_left[longint'(araddr)] = copies * (int'(arlen) + 1);
        bursts_in_flight++;
        peak_bursts = (bursts_in_flight > peak_bursts) ? bursts_in_flight : peak_bursts;
      end
      peak_ids = (outstanding > peak_ids) ? outstanding : peak_ids;
    end
  end

  // Every delivered beat belongs to a burst in flight whose beats have all
  // arrived, because a later error beat still turns the whole burst to zeros.
  task automatic deliver(input longint address, input string where);
    longint burst;
    burst = address & ~longint'(255);
    check(burst_left.exists(burst), $sformatf("%s beat %h of no burst in flight", where, address));
    if (burst_left.exists(burst)) begin
      check(arrived[burst] == burst_beats[burst], $sformatf(
            "%s beat %h delivered after %0d of %0d beats arrived",
            where,
            address,
            arrived[burst],
            burst_beats[burst]
            ));
      burst_left[burst]--;
      if (burst_left[burst] == 0) begin
        burst_left.delete(burst);
        bursts_in_flight--;
      end
    end
  endtask

  // ==========================================================================
  // Pose tables
  // ==========================================================================
  // Requests and beats are both walked through the plan of pose bursts. The
  // buffer of each reference holds entries from their first beat until the
  // testbench frees them, and reserved counts the entries of every accepted
  // pose burst not yet freed, which the buffer size bounds.
  int     pose_ar_next;
  int     pose_out_next;
  int     pose_out_beat;
  int     pose_held        [2];
  int     pose_complete    [2];
  int     pose_reserved    [2];
  int     pose_free_pct;
  longint pose_beats_seen;
  longint pose_at_limit;
  longint pose_err_beats;
  int     pose_passed;
  int     pose_passed_max;

  task automatic pose_request(input int table_ref, input int job, input int block,
                              input int column);
    pose_burst_t expected;
    check(pose_ar_next < pose_plan.size(), $sformatf("pose AR %h beyond the last pose burst",
                                                     araddr));
    if (pose_ar_next < pose_plan.size()) begin
      expected = pose_plan[pose_ar_next];
      check(job == expected.job && table_ref == expected.pose_ref && block == expected.block &&
            column == 0, $sformatf(
            "pose AR %h is job %0d reference %0d burst %0d, expected job %0d reference %0d burst %0d",
            araddr, job, table_ref, block, expected.job, expected.pose_ref, expected.block));
      check(int'(arlen) == 2 * expected.entries - 1, $sformatf(
            "pose AR %h length %0d for %0d entries", araddr, arlen, expected.entries));
      if (arready) begin
        pose_ar_next++;
        pose_reserved[expected.pose_ref] += expected.entries;
        check(pose_reserved[expected.pose_ref] <= POSE_BUF_ENTRIES, $sformatf(
              "pose AR %h reserves entry %0d of a buffer of %0d",
              araddr, pose_reserved[expected.pose_ref], POSE_BUF_ENTRIES));
        if (pose_reserved[expected.pose_ref] == POSE_BUF_ENTRIES) begin
          pose_at_limit++;
        end
      end
    end
  endtask

  function automatic logic [AXI_DATA_BITS-1:0] pose_expected(longint address);
    logic [AXI_DATA_BITS-1:0] data;
    for (int i = 0; i < 16; i++) begin
      data[16*i+:16] = mem_word(address + longint'(2 * i));
    end
    return data;
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      pose_ar_next    = 0;
      pose_out_next   = 0;
      pose_out_beat   = 0;
      pose_beats_seen = 0;
      pose_at_limit   = 0;
      pose_err_beats  = 0;
      pose_passed     = 0;
      pose_passed_max = 0;
      for (int r = 0; r < 2; r++) begin
        pose_held[r]     = 0;
        pose_complete[r] = 0;
        pose_reserved[r] = 0;
      end
      pose_free <= '0;
    end else begin

      // Entries freed in this cycle
      for (int r = 0; r < 2; r++) begin
        if (pose_free[r]) begin
          pose_reserved[r]--;
        end
      end

      // Beats in plan order
      if (pose_valid) begin
        pose_burst_t expected;
        pose_beats_seen++;
        check(pose_out_next < pose_plan.size(), "pose beat beyond the last pose burst");
        if (pose_out_next < pose_plan.size()) begin
          int     entry;
          longint address;
          bit     failed;
          expected = pose_plan[pose_out_next];
          entry    = BURST_ENTRIES * expected.block + pose_out_beat / 2;
          address  = pose_addr(expected.job, expected.pose_ref, entry, pose_out_beat % 2);
          failed   = err_burst.exists(address & ~longint'(255));
          check(int'(pose_ref) == expected.pose_ref && int'(pose_beat) == pose_out_beat % 2,
                $sformatf("pose beat of reference %0d beat %0d, expected job %0d %s",
                          pose_ref, pose_beat, expected.job,
                          $sformatf("reference %0d entry %0d beat %0d", expected.pose_ref,
                                    entry, pose_out_beat % 2)));
          check(pose_err == failed, $sformatf(
                "pose job %0d reference %0d entry %0d beat %0d error flag %0d, burst failed %0d",
                expected.job, expected.pose_ref, entry, pose_out_beat % 2, pose_err, failed));
          check(failed || pose_data == pose_expected(address), $sformatf(
                "pose job %0d reference %0d entry %0d beat %0d data mismatch",
                expected.job, expected.pose_ref, entry, pose_out_beat % 2));
          pose_err_beats += longint'(pose_err);
          deliver(address, "pose");
          if (pose_out_beat % 2 == 0) begin
            pose_held[expected.pose_ref]++;
            check(pose_held[expected.pose_ref] <= POSE_BUF_ENTRIES, $sformatf(
                  "pose reference %0d holds %0d entries", expected.pose_ref,
                  pose_held[expected.pose_ref]));
          end else begin
            pose_complete[expected.pose_ref]++;
          end
          pose_out_beat++;
          if (pose_out_beat == 2 * expected.entries) begin
            pose_out_beat = 0;
            pose_out_next++;
            if (BURST_ENTRIES * (expected.block + 1) >= job_strips[expected.job]) begin
              pose_done[expected.job]++;
            end
          end
        end
      end

      // The generator frees whole entries at its own pace
      for (int r = 0; r < 2; r++) begin
        bit release_entry;
        release_entry = pose_complete[r] > 0 && pick(0, 99) < pose_free_pct;
        if (release_entry) begin
          pose_complete[r]--;
          pose_held[r]--;
        end
        pose_free[r] <= release_entry;
      end

      // Grants to other streams while the pose stream could be granted
      if (u_dut.candidate[8]) begin
        if (u_dut.grant_any && int'(u_dut.grant_index) != 8) begin
          pose_passed++;
          pose_passed_max = (pose_passed > pose_passed_max) ? pose_passed : pose_passed_max;
        end else if (u_dut.grant_any) begin
          pose_passed = 0;
        end
      end else begin
        pose_passed = 0;
      end
    end
  end

  // ==========================================================================
  // Texture band model
  // ==========================================================================
  // Each texture stream writes its rows in raster order, so the checker
  // follows one expected position per stream.
  int     tex_job             [2][2];
  int     tex_row             [2][2];
  int     tex_word            [2][2];
  longint tex_run             [2][2];
  longint tex_expect          [2][2];
  longint tex_freed           [2][2];
  longint out_beats;
  longint dep_full;
  longint total_beats;
  longint quarter_cycle;
  longint three_quarter_cycle;
  longint first_out;
  longint last_out;

  function automatic longint done_rows(int r, int kind);
    return (kind == 0) ? longint'(tex_rows[r]) : longint'(tex_crows[r]);
  endfunction

  function automatic int run_bits(int kind);
    return (kind == 0) ? ROW_BITS : CROW_BITS;
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      for (int r = 0; r < 2; r++) begin
        for (int kind = 0; kind < 2; kind++) begin
          tex_job[r][kind]    = 0;
          tex_row[r][kind]    = 0;
          tex_word[r][kind]   = 0;
          tex_run[r][kind]    = 0;
          tex_expect[r][kind] = 0;
          tex_freed[r][kind]  = 0;
        end
        tex_lfree[r]  <= ROW_BITS'(TEX_ROWS);
        tex_cfree[r]  <= CROW_BITS'(TEX_CROWS);
        tex_llimit[r] <= longint'(TEX_ROWS);
        tex_climit[r] <= longint'(TEX_CROWS);
      end
    end else begin
      for (int r = 0; r < 2; r++) begin
        longint done_before[2];

        // Row counts
        for (int kind = 0; kind < 2; kind++) begin
          done_before[kind] = tex_expect[r][kind];
          check(done_rows(r, kind) == tex_expect[r][kind] % (longint'(1) << run_bits(kind)), $sformatf(
                "ref %0d %s rows %0d, expected %0d",
                r,
                (kind != 0) ? "CbCr" : "luma",
                done_rows(
                    r, kind
                ),
                tex_expect[r][kind]
                ));
        end

        // Writes
        if (tex_wvalid[r]) begin
          int     kind;
          int     plane;
          int     job;
          int     ring;
          longint free_row;
          kind     = int'(tex_wr[r].chroma);
          plane    = 3 * r + kind;
          job      = tex_job[r][kind];
          ring     = (kind != 0) ? TEX_CROWS : TEX_ROWS;
          free_row = (kind != 0) ? tex_climit[r] : tex_llimit[r];
          check(job < job_count, $sformatf("ref %0d texture write beyond the last job", r));
          if (job < job_count) begin
            check(int'(tex_wr[r].slot) == int'(tex_run[r][kind] % longint'(ring)), $sformatf(
                  "ref %0d plane %0d slot %0d, expected row %0d",
                  r,
                  plane,
                  tex_wr[r].slot,
                  tex_run[r][kind]
                  ));
            check(int'(tex_wr[r].word) == tex_word[r][kind], $sformatf(
                  "ref %0d plane %0d word %0d, expected %0d",
                  r,
                  plane,
                  tex_wr[r].word,
                  tex_word[r][kind]
                  ));
            check(tex_run[r][kind] < free_row, $sformatf(
                  "ref %0d plane %0d row %0d written at free limit %0d",
                  r,
                  plane,
                  tex_run[r][kind],
                  free_row
                  ));
            check(tex_wr[r].data == tex_expected(job, plane, tex_row[r][kind], tex_word[r][kind]),
                  $sformatf(
                  "ref %0d plane %0d job %0d row %0d word %0d data mismatch",
                  r,
                  plane,
                  job,
                  tex_row[r][kind],
                  tex_word[r][kind]
                  ));
            deliver(beat_addr(job, plane, tex_row[r][kind], tex_word[r][kind]), "texture");
            tex_word[r][kind]++;
            if (tex_word[r][kind] == row_beats(job)) begin
              tex_word[r][kind] = 0;
              tex_row[r][kind]++;
              tex_run[r][kind]++;
              tex_expect[r][kind] = tex_run[r][kind];
              if (tex_row[r][kind] == plane_rows(job, plane)) begin
                tex_row[r][kind] = 0;
                tex_done[job]++;
                tex_job[r][kind]++;
              end
            end
          end
        end

        // Consumer releases complete rows at its own pace
        for (int kind = 0; kind < 2; kind++) begin
          if (tex_freed[r][kind] < done_before[kind] && pick(0, 99) < tex_free_pct) begin
            tex_freed[r][kind]++;
          end
        end
        tex_lfree[r]  <= ROW_BITS'(tex_freed[r][0] + TEX_ROWS);
        tex_cfree[r]  <= CROW_BITS'(tex_freed[r][1] + TEX_CROWS);
        tex_llimit[r] <= tex_freed[r][0] + longint'(TEX_ROWS);
        tex_climit[r] <= tex_freed[r][1] + longint'(TEX_CROWS);
      end
    end
  end

  // ==========================================================================
  // Depth consumers
  // ==========================================================================
  int dep_job [4];
  int dep_row [4];
  int dep_word[4];

  always @(posedge clk) begin
    if (!rst_n) begin
      for (int d = 0; d < 4; d++) begin
        dep_job[d]  = 0;
        dep_row[d]  = 0;
        dep_word[d] = 0;
        dep_ready[d] <= 1'b0;
      end
    end else begin
      for (int d = 0; d < 4; d++) begin
        if (dep_valid[d] && dep_ready[d]) begin
          int job;
          int plane;
          job   = dep_job[d];
          plane = 3 * (d / 2) + 2;
          check(job < job_count, $sformatf("depth %0d beat beyond the last job", d));
          if (job < job_count) begin
            check(
                dep_data[d] == dep_expected(job, plane, dep_row[d], dep_word[d]), $sformatf(
                "depth %0d job %0d row %0d word %0d data mismatch", d, job, dep_row[d], dep_word[d]
                ));
            deliver(beat_addr(job, plane, dep_row[d], dep_word[d]), "depth");
            dep_word[d]++;
            if (dep_word[d] == row_beats(job)) begin
              dep_word[d] = 0;
              dep_row[d]++;
              if (dep_row[d] == plane_rows(job, plane)) begin
                dep_row[d] = 0;
                dep_done[job]++;
                dep_job[d]++;
              end
            end
          end
        end
        dep_ready[d] <= (pick(0, 99) < dep_ready_pct);
      end
    end
  end

  // ==========================================================================
  // Mesh consumers
  // ==========================================================================
  // Knot rows arrive in order per eye, and jobs without a mesh send none.
  // Each eye keeps mesh_slack rows of space and frees a row at its own pace.
  int     mesh_job        [2];
  int     mesh_row        [2];
  int     mesh_beat       [2];
  longint mesh_rows       [2];
  longint mesh_freed      [2];
  longint mesh_beats_seen;
  int     mesh_slack;
  int     mesh_free_pct;

  always @(posedge clk) begin
    if (!rst_n) begin
      for (int e = 0; e < 2; e++) begin
        mesh_job[e]   = 0;
        mesh_row[e]   = 0;
        mesh_beat[e]  = 0;
        mesh_rows[e]  = 0;
        mesh_freed[e] = 0;
        mesh_free[e]  <= KNOT_ROW_BITS'(mesh_slack);
        mesh_limit[e] <= longint'(mesh_slack);
      end
      mesh_beats_seen = 0;
    end else begin
      for (int e = 0; e < 2; e++) begin
        while (mesh_job[e] < job_count && !job_mesh[mesh_job[e]] && mesh_done[mesh_job[e]] < 2) begin
          mesh_done[mesh_job[e]]++;
          mesh_job[e]++;
        end
        if (mesh_valid[e]) begin
          int job;
          int plane;
          job   = mesh_job[e];
          plane = REF_PLANES + e;
          mesh_beats_seen++;
          check(job < job_count, $sformatf("eye %0d knot beat beyond the last mesh job", e));
          if (job < job_count) begin
            check(mesh_data[e] == mesh_expected(job, plane, mesh_row[e], mesh_beat[e]), $sformatf(
                  "eye %0d job %0d knot row %0d beat %0d data mismatch",
                  e,
                  job,
                  mesh_row[e],
                  mesh_beat[e]
                  ));
            check(mesh_rows[e] < mesh_limit[e], $sformatf(
                  "eye %0d knot row %0d delivered beyond the free limit", e, mesh_rows[e]));
            deliver(beat_addr(job, plane, mesh_row[e], mesh_beat[e]), "knot");
            mesh_beat[e]++;
            if (mesh_beat[e] == mesh_beats(job)) begin
              mesh_beat[e] = 0;
              mesh_row[e]++;
              mesh_rows[e]++;
              if (mesh_row[e] == plane_rows(job, plane)) begin
                mesh_row[e] = 0;
                mesh_done[job]++;
                mesh_job[e]++;
              end
            end
          end
        end
        if (mesh_freed[e] < mesh_rows[e] && pick(0, 99) < mesh_free_pct) begin
          mesh_freed[e]++;
        end
        mesh_free[e]  <= KNOT_ROW_BITS'(mesh_freed[e] + longint'(mesh_slack));
        mesh_limit[e] <= mesh_freed[e] + longint'(mesh_slack);
      end
    end
  end

  // ==========================================================================
  // Error pulses and handshake rules
  // ==========================================================================
  int err_seen[2];
  int err_job_seen[MAX_JOBS];
  bit in_reset;

  // Output beats: texture writes, depth beats of eye 0 of each reference and
  // pose beats
  always @(posedge clk) begin
    int beats;
    beats = int'(tex_wvalid[0]) + int'(tex_wvalid[1]) + int'(dep_valid[0] && dep_ready[0]) +
            int'(dep_valid[2] && dep_ready[2]) + int'(pose_valid);
    if (!rst_n) begin
      out_beats = 0;
      first_out = -1;
      last_out  = -1;
      dep_full  = 0;
    end else if (beats != 0) begin
      if (out_beats < total_beats / 4 && out_beats + longint'(beats) >= total_beats / 4) begin
        quarter_cycle = cycle;
      end
      if (out_beats < 3 * total_beats / 4 && out_beats + longint'(beats) >= 3 * total_beats / 4) begin
        three_quarter_cycle = cycle;
      end
      out_beats += longint'(beats);
      if (first_out < 0) begin
        first_out = cycle;
      end
      last_out = cycle;
    end
    if (rst_n && u_dut.dep_space != 2'b11) begin
      dep_full++;
    end
  end

  always @(posedge clk) begin
    cycle++;
    if (!rst_n) begin
      err_seen[0] = 0;
      err_seen[1] = 0;
      for (int j = 0; j < MAX_JOBS; j++) begin
        err_job_seen[j] = 0;
      end
      check(!arvalid && !rready, "read channel valid or ready during reset");
      if (in_reset) begin
        check(!pose_valid, "pose beat during reset");
      end
      in_reset = 1'b1;
    end else begin
      in_reset = 1'b0;
      // A pulse belongs to the oldest job of its bank with a failed burst
      // not yet counted, and that job must still hold the bank.
      if (rd_err) begin
        int b;
        int job;
        b   = int'(rd_err_bank);
        job = -1;
        err_seen[b]++;
        for (int j = b; j < job_count; j += 2) begin
          if (job < 0 && err_job_seen[j] < err_job[j]) begin
            job = j;
          end
        end
        check(job >= 0, $sformatf("read error pulse on bank %0d without a failed burst", b));
        if (job >= 0) begin
          check(bank[b].valid && int'(bank[b].job.seq) == job, $sformatf(
                "read error of job %0d flagged while bank %0d holds job %0d (valid %0d)",
                job,
                b,
                bank[b].job.seq,
                bank[b].valid
                ));
          err_job_seen[job]++;
        end
      end
      if (dep_valid != '0 || tex_wvalid != '0 || mesh_valid != '0 || pose_valid) begin
        check(busy, "output beat while not busy");
      end
    end
  end

  // ==========================================================================
  // Frame counts
  // ==========================================================================
  // A stream may count a job only once every burst of the job in its plane
  // has had its RLAST handshake. Stream k reads plane k, and the pose stream
  // both pose tables.
  logic [8:0][SEQ_BITS-1:0] frames_seen;

  function automatic int bursts_of(int job, int stream);
    if (stream == 8) begin
      return (job_strips[job] != 0) ? 2 * plane_rows(job, POSE_PLANE) : 0;
    end
    return plane_rows(job, stream) * ((row_bytes(job, stream) + 255) / 256);
  endfunction

  function automatic int bursts_returned(int job, int stream);
    int count;
    count = 0;
    foreach (arrived[address]) begin
      int j, plane, row, column;
      if (decode(address, j, plane, row, column) && j == job &&
          ((plane == stream) || (stream == 8 && plane >= POSE_PLANE)) &&
          burst_beats.exists(address) && arrived[address] == burst_beats[address]) begin
        count++;
      end
    end
    return count;
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      frames_seen = '0;
    end else begin
      for (int k = 0; k < 9; k++) begin
        if (stream_frames[k] != frames_seen[k]) begin
          int job;
          job = int'(frames_seen[k]);
          check(stream_frames[k] == frames_seen[k] + 1'b1, $sformatf(
                "stream %0d count moved from %0d to %0d", k, frames_seen[k], stream_frames[k]));
          check(job < job_count, $sformatf("stream %0d counted job %0d of %0d", k, job, job_count));
          if (job < job_count) begin
            int returned;
            returned = bursts_returned(job, k);
            check(returned == bursts_of(job, k), $sformatf(
                  "stream %0d counted job %0d with %0d of its %0d bursts returned",
                  k,
                  job,
                  returned,
                  bursts_of(job, k)
                  ));
          end
          frames_seen[k] = stream_frames[k];
        end
      end
    end
  end

  // In the late error session one burst returns late with an error. Its
  // stream must not count the burst's job before the burst is delivered and
  // its error pulse has named the job's bank in an earlier cycle. Sampled on
  // the falling edge, when every process of the rising edge has run.
  int  slow_stream;
  int  slow_job;
  bit  slow_pulsed;
  bit  slow_counted;

  always @(negedge clk) begin
    if (!rst_n) begin
      slow_pulsed  = 1'b0;
      slow_counted = 1'b0;
    end else if (slow_addr >= 0) begin
      if (!slow_counted && int'(stream_frames[slow_stream]) > slow_job) begin
        slow_counted = 1'b1;
        check(burst_beats.exists(slow_addr) && !burst_left.exists(slow_addr), $sformatf(
              "late error: stream %0d counted job %0d before its burst %h was delivered",
              slow_stream, slow_job, slow_addr));
        check(slow_pulsed, $sformatf(
              "late error: stream %0d counted job %0d before its error pulse on bank %0d",
              slow_stream, slow_job, slow_job % 2));
      end
      if (rd_err && int'(rd_err_bank) == slow_job % 2 && arrived.exists(slow_addr) &&
          burst_beats.exists(slow_addr) && arrived[slow_addr] == burst_beats[slow_addr]) begin
        slow_pulsed = 1'b1;
      end
    end
  end

  // ==========================================================================
  // Sessions
  // ==========================================================================
  longint release_cycle;

  function automatic void add_job(input int width, input int height);
    add_mesh_job(width, height, 1'b0, width, height);
  endfunction

  function automatic void add_mesh_job(input int width, input int height, input bit mesh,
                                       input int out_width, input int out_height);
    int j;
    int beats;
    j = job_count;
    job_count++;
    job_width[j]      = width;
    job_height[j]     = height;
    job_mesh[j]       = mesh;
    job_out_width[j]  = out_width;
    job_out_height[j] = out_height;
    dep_done[j]       = 0;
    tex_done[j]       = 0;
    mesh_done[j]      = 0;
    pose_done[j]      = 2;
    job_strips[j]     = 0;
    job_pose[j][0]    = 0;
    job_pose[j][1]    = 0;
    beats             = 2 * (2 * height + height / 2) * (width / 16);
    total_beats += longint'(beats);
    for (int r = 0; r < 2; r++) begin
      job_isp[j][r] = int'(SEQ_BITS'(isp_base[r] + SEQ_BITS'(j)));
    end
    for (int p = 0; p < PLANES; p++) begin
      int blocks;
      int region;
      blocks = (row_bytes(j, p) + 255) / 256 + pick(0, 3);
      region = j * PLANES + p + 1;
      job_base[j][p] = (longint'(region) << 30) + longint'(pick(0, 15) * 256) +
          ((j % 2 == 1) ? (longint'(1) << 39) : 64'd0);
      job_stride[j][p] = longint'(blocks * 256);
    end
  endfunction

  // A job with pose tables of strips entries per reference, each table in a
  // region of its own at a random 256-byte offset
  function automatic void add_pose_job(input int width, input int height, input int strips);
    int j;
    j = job_count;
    add_job(width, height);
    job_strips[j] = strips;
    pose_done[j]  = 0;
    total_beats += longint'(2 * POSE_ENTRY_BEATS * strips);
    for (int r = 0; r < 2; r++) begin
      int region;
      region = MAX_JOBS * PLANES + 2 * j + r + 1;
      job_pose[j][r] = (longint'(region) << 30) + longint'(pick(0, 15) * 256);
    end
    for (int block = 0; block < (strips + BURST_ENTRIES - 1) / BURST_ENTRIES; block++) begin
      for (int r = 0; r < 2; r++) begin
        pose_burst_t burst;
        burst.job      = j;
        burst.pose_ref = r;
        burst.block    = block;
        burst.entries  = (strips - BURST_ENTRIES * block < BURST_ENTRIES) ?
                         strips - BURST_ENTRIES * block : BURST_ENTRIES;
        pose_plan.push_back(burst);
      end
    end
  endfunction

  // Reset is asserted before the next session's jobs replace the tables, so
  // no checker sees old traffic against new jobs.
  task automatic enter_reset();
    @(negedge clk);
    fails += slave_fails;
    rst_n = 1'b0;
    @(negedge clk);
    clear_session();
    total_beats = 0;
  endtask

  task automatic leave_reset();
    repeat (4) @(negedge clk);
    release_cycle = cycle;
    rst_n = 1'b1;
  endtask

  task automatic dump_state();
    for (int j = 0; j < job_count; j++) begin
      $display("  job %0d: %0dx%0d depth done %0d texture done %0d", j, job_width[j],
               job_height[j], dep_done[j], tex_done[j]);
    end
    for (int b = 0; b < 2; b++) begin
      $display("  bank %0d: valid %0d seq %0d", b, bank[b].valid, bank[b].job.seq);
    end
    for (int r = 0; r < 2; r++) begin
      $display("  isp %0d: started %0d frame %0d rows %0d; luma %0d/%0d CbCr %0d/%0d rows/free", r,
               isp_started[r], isp_frame[r], isp_rows[r], tex_rows[r], tex_lfree[r], tex_crows[r],
               tex_cfree[r]);
    end
    for (int d = 0; d < 4; d++) begin
      $display("  depth %0d: job %0d row %0d word %0d valid %0d", d, dep_job[d], dep_row[d],
               dep_word[d], dep_valid[d]);
    end
    $display("  outstanding %0d busy %0d", outstanding, busy);
  endtask

  // Runs until every job is complete at every consumer, then checks idle.
  task automatic finish_session(input string name, input longint limit);
    longint start;
    longint idle;
    longint seen;
    bit     complete;
    start    = cycle;
    idle     = 0;
    seen     = out_beats;
    complete = 1'b0;
    while (!complete && cycle - start < limit && idle < longint'(WATCHDOG_IDLE)) begin
      @(posedge clk);
      complete = 1'b1;
      for (int j = 0; j < job_count; j++) begin
        complete = complete && job_complete(j);
      end
      idle = (out_beats == seen) ? idle + 1 : 0;
      seen = out_beats;
    end
    check(complete, $sformatf(
          "%s: jobs not complete after %0d cycles (watchdog)", name, cycle - start));
    if (!complete) begin
      dump_state();
    end
    repeat (20) @(posedge clk);
    check(!busy, $sformatf("%s: busy after every job completed", name));
    check(outstanding == 0, $sformatf("%s: bursts left outstanding", name));
    check(err_seen[0] == err_injected[0] && err_seen[1] == err_injected[1], $sformatf(
          "%s: error pulses %0d/%0d, injected %0d/%0d",
          name,
          err_seen[0],
          err_seen[1],
          err_injected[0],
          err_injected[1]
          ));
    for (int j = 0; j < job_count; j++) begin
      check(err_job_seen[j] == err_job[j], $sformatf(
            "%s: job %0d error pulses %0d, failed bursts %0d", name, j, err_job_seen[j], err_job[j]
            ));
    end
    check(bursts_in_flight == 0, $sformatf("%s: %0d bursts never delivered", name, bursts_in_flight
          ));
    check(pose_ar_next == pose_plan.size() && pose_out_next == pose_plan.size(), $sformatf(
          "%s: %0d and %0d of %0d pose bursts requested and delivered",
          name, pose_ar_next, pose_out_next, pose_plan.size()));
    check(int'(stream_frames[8]) == job_count, $sformatf(
          "%s: pose stream at frame %0d after %0d jobs", name, stream_frames[8], job_count));
    for (int k = 0; k < 8; k++) begin
      check(int'(stream_frames[k]) == job_count, $sformatf(
            "%s: stream %0d at frame %0d after %0d jobs", name, k, stream_frames[k], job_count));
    end
    check(pose_passed_max <= 8, $sformatf(
          "%s: %0d grants to other streams while the pose stream waited", name, pose_passed_max));
    $display("rd: %s: %0d jobs, %0d bursts, %0d errors, %0d output beats in %0d cycles", name,
             job_count, bursts, err_injected[0] + err_injected[1], out_beats, cycle - start);
    $display("rd: %s: peak %0d bursts and %0d IDs in flight", name, peak_bursts, peak_ids);
    $display(
        "rd: %s: %0d bursts overtaking, %0d short ahead of full, %0d ID switches, %0d reversed in a row",
        name, overtakes, short_ahead, id_switches, reversed_run);
    $display("rd: %s: %0d texture bursts at the free limit, %0d cycles of full depth FIFOs", name,
             at_free_limit, dep_full);
    if (pose_beats_seen != 0) begin
      $display("rd: %s: %0d pose beats, %0d pose bursts filling a buffer, %0d failed pose bursts,%s",
               name, pose_beats_seen, pose_at_limit, pose_errors(),
               $sformatf(" %0d flagged beats, at most %0d grants passing a waiting pose burst",
                         pose_err_beats, pose_passed_max));
    end
    if (mesh_beats_seen != 0) begin
      $display("rd: %s: %0d knot beats, %0d knot bursts at the free limit, %0d failed knot bursts",
               name, mesh_beats_seen, at_mesh_limit, mesh_errors());
    end
  endtask

  function automatic int mesh_errors();
    int count;
    count = 0;
    foreach (err_burst[address]) begin
      int job, plane, row, column;
      if (decode(address, job, plane, row, column) && plane >= REF_PLANES && plane < POSE_PLANE) begin
        count++;
      end
    end
    return count;
  endfunction

  function automatic int pose_errors();
    int count;
    count = 0;
    foreach (err_burst[address]) begin
      int job, plane, row, column;
      if (decode(address, job, plane, row, column) && plane >= POSE_PLANE) begin
        count++;
      end
    end
    return count;
  endfunction

  function automatic void slave_defaults();
    order          = ORDER_RANDOM;
    err_knot_pct   = -1;
    err_pose_pct   = -1;
    err_multi      = 1'b0;
    hold_per_mille = 0;
    hold_max       = 0;
    slow_addr      = -1;
    slow_latency   = 0;
  endfunction

  function automatic void traffic_random();
    lat_min        = 200;
    lat_max        = 600;
    arready_pct    = 70;
    gap_pct        = 20;
    err_pct        = 4;
    dep_ready_pct  = 40;
    tex_free_pct   = 30;
    isp_gap_min    = 20;
    isp_gap_max    = 400;
    bank_delay_max = 300;
    mesh_slack     = 3;
    mesh_free_pct  = 5;
    pose_free_pct  = 10;
    isp_all_ready  = 1'b0;
    preload_banks  = 1'b0;
    isp_base[0]    = 16'd0;
    isp_base[1]    = 16'd0;
    slave_defaults();
  endfunction

  function automatic void traffic_open(input int latency_min, input int latency_max);
    lat_min        = latency_min;
    lat_max        = latency_max;
    arready_pct    = 100;
    gap_pct        = 0;
    err_pct        = 0;
    dep_ready_pct  = 100;
    tex_free_pct   = 100;
    isp_gap_min    = 1;
    isp_gap_max    = 1;
    bank_delay_max = 0;
    mesh_slack     = 3;
    mesh_free_pct  = 100;
    pose_free_pct  = 100;
    isp_all_ready  = 1'b1;
    preload_banks  = 1'b1;
    isp_base[0]    = 16'd0;
    isp_base[1]    = 16'd0;
    slave_defaults();
  endfunction

  // Order sessions: reads of 200 to 600 cycles, rows ready soon, and narrow
  // rows with four-beat bursts beside full bursts.
  function automatic void traffic_order(input order_e response_order);
    traffic_random();
    order       = response_order;
    isp_gap_min = 1;
    isp_gap_max = 20;
  endfunction

  function automatic void add_order_jobs();
    add_job(64, 12);
    add_job(192, 8);
    add_job(MAX_WIDTH, 2);
  endfunction

  int  seed;
  real rate;

  // The middle half of the output beats gives the steady rate, free of the
  // pipeline fill and drain.
  task automatic report_rate(input string latency, input string traffic = "");
    real whole;
    whole = real'(out_beats) / real'(last_out - first_out + 1);
    rate  = real'(total_beats / 2) / real'(three_quarter_cycle - quarter_cycle);
    $display("rd: throughput %.3f beats per clock steady, %.3f over the session, %s cycle reads%s",
             rate, whole, latency, traffic);
  endtask
  longint wait_start;

  // Two full-width jobs with nothing throttled, with pose tables of strips
  // entries when strips is not zero
  task automatic open_session(input string name, input int latency_min, input int latency_max,
                              input int strips);
    enter_reset();
    traffic_open(latency_min, latency_max);
    for (int j = 0; j < 2; j++) begin
      if (strips != 0) begin
        add_pose_job(MAX_WIDTH, 16, strips);
      end else begin
        add_job(MAX_WIDTH, 16);
      end
    end
    leave_reset();
    finish_session(name, 3000000);
    report_rate($sformatf("%0d-%0d", latency_min, latency_max),
                (strips != 0) ? " with pose tables" : "");
  endtask

  initial begin
    if (!$value$plusargs("seed=%d", seed)) begin
      seed = 1;
    end
    void'($urandom(seed));
    fails  = 0;
    checks = 0;
    cycle  = 0;
    clear_session();
    traffic_random();

    // Mixed sizes, late ISP, errors and backpressure
    enter_reset();
    traffic_random();
    add_job(MAX_WIDTH, 6);
    add_job(64, 10);
    add_job(192, 8);
    add_job(128, 4);
    add_job(256, 2);
    leave_reset();
    finish_session("random", 3000000);

    // Reset while bursts are outstanding
    enter_reset();
    traffic_random();
    isp_gap_min = 5;
    isp_gap_max = 40;
    add_job(MAX_WIDTH, 8);
    add_job(128, 6);
    leave_reset();
    wait_start = cycle;
    while (!(outstanding >= 16 && out_beats > 0) && cycle - wait_start < 100000) begin
      @(posedge clk);
    end
    check(outstanding >= 16 && out_beats > 0, "no traffic to reset into");
    repeat (pick(0, 50)) @(posedge clk);
    $display("rd: reset with %0d bursts outstanding after %0d output beats", outstanding,
             out_beats);

    // First access right after reset, ISP counters near wrap
    enter_reset();
    traffic_random();
    isp_all_ready = 1'b1;
    preload_banks = 1'b1;
    arready_pct   = 100;
    isp_base[0]   = 16'hFFFD;
    isp_base[1]   = 16'h7FFE;
    add_job(256, 4);
    add_job(64, 12);
    add_job(MAX_WIDTH, 2);
    leave_reset();
    wait_start = cycle;
    while (first_ar_cycle < 0 && cycle - wait_start < 100) begin
      @(posedge clk);
    end
    check(first_ar_cycle >= 0 && first_ar_cycle - release_cycle <= 4, $sformatf(
          "first read address %0d cycles after reset", first_ar_cycle - release_cycle));
    finish_session("after reset", 3000000);

    // Late ISP rows with wrapping frame numbers
    enter_reset();
    traffic_random();
    isp_base[0] = 16'hFFFF;
    isp_base[1] = 16'h0000;
    isp_gap_min = 200;
    isp_gap_max = 900;
    add_job(128, 6);
    add_job(256, 6);
    leave_reset();
    finish_session("late ISP", 3000000);

    // Slow texture consumer wrapping the ring several times
    enter_reset();
    traffic_random();
    isp_gap_min  = 1;
    isp_gap_max  = 30;
    tex_free_pct = 2;
    lat_min      = 20;
    lat_max      = 60;
    add_job(64, 2 * TEX_ROWS + 2);
    add_job(128, TEX_ROWS);
    leave_reset();
    finish_session("texture ring", 3000000);
    check(at_free_limit > 0, "texture ring: free limit never reached");
    check(dep_full > 0, "texture ring: depth FIFOs never full");

    // Mesh jobs between jobs without one, slow knot consumers, errors
    enter_reset();
    traffic_random();
    err_pct      = 10;
    err_knot_pct = 30;
    mesh_slack   = 1;
    add_mesh_job(256, 8, 1'b1, 128, 6);
    add_mesh_job(64, 96, 1'b1, 64, 96);
    add_mesh_job(128, 6, 1'b0, 128, 6);
    add_mesh_job(MAX_WIDTH, 6, 1'b1, MAX_WIDTH, 6);
    add_mesh_job(64, 4, 1'b1, 64, 2);
    add_mesh_job(MAX_WIDTH, 2, 1'b1, 64, 2);
    add_mesh_job(192, 4, 1'b0, 64, 2);
    leave_reset();
    finish_session("mesh", 3000000);
    check(mesh_beats_seen > 0, "mesh: no knot beats");
    check(at_mesh_limit > 0, "mesh: knot free limit never reached");
    check(mesh_errors() > 0, "mesh: no failed knot burst");

    // Responses in issue order
    enter_reset();
    traffic_order(ORDER_IN);
    add_order_jobs();
    leave_reset();
    finish_session("in order", 3000000);
    check(overtakes == 0, "in order: a burst completed ahead of an earlier one");

    // Responses newest first
    enter_reset();
    traffic_order(ORDER_REVERSE);
    add_order_jobs();
    leave_reset();
    finish_session("reversed", 3000000);
    check(reversed_run >= MIN_REVERSED_RUN, $sformatf(
          "reversed: longest newest-first run %0d bursts", reversed_run));

    // Beats of every open burst interleaved
    enter_reset();
    traffic_order(ORDER_RANDOM);
    gap_pct = 0;
    add_order_jobs();
    leave_reset();
    finish_session("interleaved", 3000000);
    check(id_switches > 0 && overtakes > 0, "interleaved: no beats interleaved");

    // Row-end bursts of narrow rows and knot rows returned ahead of full bursts
    enter_reset();
    traffic_order(ORDER_SHORT);
    add_mesh_job(192, 8, 1'b1, 192, 8);
    add_mesh_job(64, 16, 1'b1, 64, 16);
    add_mesh_job(64, 8, 1'b0, 64, 8);
    leave_reset();
    finish_session("short first", 3000000);
    check(short_ahead > 0, "short first: no short burst completed ahead of a full one");

    // Error responses on several beats of bursts returned newest first
    enter_reset();
    traffic_order(ORDER_REVERSE);
    err_pct      = 15;
    err_knot_pct = 75;
    err_multi    = 1'b1;
    add_mesh_job(192, 8, 1'b1, 128, 8);
    add_mesh_job(64, 12, 1'b1, 64, 12);
    add_mesh_job(MAX_WIDTH, 2, 1'b0, MAX_WIDTH, 2);
    leave_reset();
    finish_session("errors reordered", 3000000);
    check(err_kind[0] > 0 && err_kind[1] > 0 && err_kind[2] > 0, $sformatf(
          "errors reordered: failed texture, depth and knot bursts %0d %0d %0d",
          err_kind[0],
          err_kind[1],
          err_kind[2]
          ));

    // Long ARREADY stalls and RVALID gaps
    enter_reset();
    traffic_order(ORDER_RANDOM);
    arready_pct    = 50;
    gap_pct        = 40;
    hold_per_mille = 2;
    hold_max       = 1200;
    add_order_jobs();
    leave_reset();
    finish_session("stalls", 3000000);
    $display("rd: stalls: longest ARREADY stall %0d cycles, longest RVALID gap %0d cycles",
             longest_ar_stall, longest_r_gap);
    check(longest_ar_stall >= LONG_STALL && longest_r_gap >= LONG_STALL,
          "stalls: no long ARREADY stall or RVALID gap");

    // Pose tables of 1 to NS_MAX entries between jobs without strips, entries
    // freed slowly, errors
    enter_reset();
    traffic_random();
    err_pct       = 6;
    err_pose_pct  = 30;
    pose_free_pct = 2;
    add_pose_job(64, 4, 1);
    add_job(128, 4);
    add_pose_job(64, 6, NS_MAX);
    add_pose_job(192, 2, 5);
    add_mesh_job(64, 8, 1'b1, 64, 8);
    job_strips[job_count-1] = 0;
    add_pose_job(64, 2, 4);
    add_pose_job(128, 2, 3);
    add_job(64, 2);
    add_pose_job(64, 4, NS_MAX - 1);
    add_pose_job(64, 2, 2);
    leave_reset();
    finish_session("poses slow", 3000000);
    check(pose_at_limit > 0, "poses slow: pose buffer never full");
    check(pose_errors() > 0, "poses slow: no failed pose burst");

    // Entries freed at once, responses newest first, errors on several beats
    enter_reset();
    traffic_order(ORDER_REVERSE);
    err_pct       = 8;
    err_pose_pct  = 40;
    err_multi     = 1'b1;
    pose_free_pct = 100;
    add_pose_job(64, 4, 9);
    add_pose_job(192, 4, NS_MAX);
    add_job(64, 4);
    add_pose_job(64, 6, 6);
    add_pose_job(64, 4, 7);
    leave_reset();
    finish_session("poses reversed", 3000000);
    check(pose_errors() > 0, "poses reversed: no failed pose burst");

    // Short pose bursts returned ahead of full ones, every NS to NS_MAX
    enter_reset();
    traffic_order(ORDER_SHORT);
    pose_free_pct = 50;
    for (int strips = 1; strips <= 8; strips++) begin
      add_pose_job(64, 2, strips);
    end
    add_pose_job(64, 2, NS_MAX - 1);
    add_pose_job(64, 2, NS_MAX);
    leave_reset();
    finish_session("poses short first", 3000000);
    check(short_ahead > 0, "poses short first: no short burst completed ahead of a full one");

    // Beats of every open burst interleaved, entries freed at random
    enter_reset();
    traffic_order(ORDER_RANDOM);
    gap_pct       = 0;
    err_pose_pct  = 20;
    pose_free_pct = 25;
    add_pose_job(64, 12, NS_MAX);
    add_pose_job(192, 8, 11);
    add_pose_job(MAX_WIDTH, 2, 13);
    leave_reset();
    finish_session("poses interleaved", 3000000);
    check(id_switches > 0 && overtakes > 0, "poses interleaved: no beats interleaved");
    check(pose_errors() > 0, "poses interleaved: no failed pose burst");

    // Reset while pose bursts are outstanding and entries held
    enter_reset();
    traffic_random();
    lat_min       = 100;
    lat_max       = 300;
    pose_free_pct = 1;
    add_pose_job(MAX_WIDTH, 8, NS_MAX);
    add_pose_job(128, 6, NS_MAX);
    leave_reset();
    wait_start = cycle;
    while (!(pose_beats_seen > 0 && pose_ar_next > pose_out_next + 1) && cycle - wait_start < 100000) begin
      @(posedge clk);
    end
    check(pose_beats_seen > 0 && pose_ar_next > pose_out_next + 1, "no pose traffic to reset into");
    $display("rd: reset with %0d pose bursts outstanding after %0d pose beats",
             pose_ar_next - pose_out_next, pose_beats_seen);

    // The last luma burst of a job fails and returns 2,000 cycles late, with
    // every other read short and nothing throttled
    enter_reset();
    traffic_open(20, 40);
    add_job(256, 4);
    add_job(256, 4);
    slow_stream  = 0;
    slow_job     = 0;
    slow_latency = 2000;
    slow_addr    = beat_addr(0, 0, job_height[0] - 1, (row_bytes(0, 0) - 1) / 256 * 8);
    leave_reset();
    finish_session("late error", 3000000);
    check(slow_counted && slow_pulsed, "late error: slow burst's job never counted or never flagged");

    // Throughput with short reads, nothing throttled, then the same with both
    // pose tables of every job at NS_MAX
    open_session("open short", 20, 40, 0);
    check(rate >= 0.95, "throughput below one beat per clock with short reads");
    open_session("open short poses", 20, 40, NS_MAX);
    check(rate >= 0.95, "throughput below one beat per clock with short reads and poses");

    // Throughput at the specified read latency. In-order retirement holds
    // each slot up to the longest latency.
    open_session("open long", 200, 600, 0);
    check(rate >= real'(RD_OUTSTANDING * BURST_BEATS) / real'(lat_max + 40),
          "throughput with 200-600 cycle reads below 32 bursts per longest latency");
    open_session("open long poses", 200, 600, NS_MAX);
    check(rate >= real'(RD_OUTSTANDING * BURST_BEATS) / real'(lat_max + 40),
          "throughput with 200-600 cycle reads and poses below 32 bursts per longest latency");

    fails += slave_fails;
    $display("rd: %0d passed, %0d failed", checks - fails, fails);
    if (fails != 0) begin
      $fatal(1, "rd: test failed");
    end
    $finish;
  end

endmodule
