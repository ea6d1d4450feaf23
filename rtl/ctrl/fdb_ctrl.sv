// ============================================================================
// fdb_ctrl.sv : control unit, registers, job queue and interrupts
// ============================================================================

module fdb_ctrl
  import fdb_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input  logic                       i_csr_awvalid,
    output logic                       o_csr_awready,
    input  logic [  CSR_ADDR_BITS-1:0] i_csr_awaddr,
    /* verilator lint_off UNUSEDSIGNAL */
    // Protection attributes are accepted and ignored, every access is allowed
    input  logic [                2:0] i_csr_awprot,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                       i_csr_wvalid,
    output logic                       o_csr_wready,
    input  logic [  CSR_DATA_BITS-1:0] i_csr_wdata,
    input  logic [CSR_DATA_BITS/8-1:0] i_csr_wstrb,
    output logic                       o_csr_bvalid,
    input  logic                       i_csr_bready,
    output logic [                1:0] o_csr_bresp,
    input  logic                       i_csr_arvalid,
    output logic                       o_csr_arready,
    input  logic [  CSR_ADDR_BITS-1:0] i_csr_araddr,
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic [                2:0] i_csr_arprot,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                       o_csr_rvalid,
    input  logic                       i_csr_rready,
    output logic [  CSR_DATA_BITS-1:0] o_csr_rdata,
    output logic [                1:0] o_csr_rresp,

    input  logic [1:0]               i_isp_frame_start,
    input  logic [1:0]               i_isp_row_done,
    output logic [1:0]               o_isp_started,
    output logic [1:0][SEQ_BITS-1:0] o_isp_frame,
    output logic [1:0][        15:0] o_isp_rows,

    output logic o_job_valid,
    output job_t o_job,
    input  logic i_job_take,

    /* verilator lint_off UNUSEDSIGNAL */
    // Only the valid bit, ISP frame numbers and height of each bank are used
    input bank_t [1:0] i_bank,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic        i_busy,

    input logic       i_pose_event,
    input logic       i_pose_bank,
    input logic       i_rd_err,
    input logic       i_rd_err_bank,
    input logic       i_wr_err,
    input logic       i_wr_err_bank,
    input logic [3:0] i_band_drop,
    input logic [3:0] i_band_drop_bank,
    input logic [3:0] i_win_drop,
    input logic [3:0] i_win_drop_bank,
    input logic [3:0] i_mesh_drop,
    /* verilator lint_off UNUSEDSIGNAL */
    // Mesh drops are only counted, the frame flag comes from the mesh events
    input logic [3:0] i_mesh_drop_bank,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic [1:0] i_mesh_flag,
    input logic [1:0] i_mesh_flag_bank,
    input logic [1:0] i_mesh_pace,
    input logic [1:0] i_mesh_pace_bank,

    input logic                i_frame_done,
    input logic [SEQ_BITS-1:0] i_frame_done_seq,
    input logic                i_frame_done_bank,

    input logic [1:0][        15:0] i_eye_rows,
    input logic [1:0][SEQ_BITS-1:0] i_eye_seq,

    output logic o_irq
);

  // ==========================================================================
  // Local formats
  // ==========================================================================
  localparam int STRB_BITS = CSR_DATA_BITS / 8;
  localparam int WORD_ADDR_BITS = CSR_ADDR_BITS - 2;
  localparam int LEVEL_BITS = $clog2(JOB_QUEUE_DEPTH + 1);
  localparam int CNT_BITS = 32;
  localparam int INC_BITS = 3;
  localparam int ISP_ROWS_BITS = 15;

  typedef enum int {
    CNT_BAND,
    CNT_WIN,
    CNT_RD_ERR,
    CNT_WR_ERR,
    CNT_REFUSED,
    CNT_FRAMES,
    CNT_MESH,
    CNT_NUM
  } counter_e;

  localparam int STATUS_FULL = 3;
  localparam int STATUS_IDLE = 4;
  localparam int STATUS_BANK0 = 5;
  localparam int STATUS_BANK1 = 6;
  localparam int STATUS_DONE = 7;
  localparam int DONE_FLAGS_LSB = 16;
  localparam int DONE_OVERFLOW = 30;
  localparam int DONE_VALID = 31;
  localparam int ISP_ROWS_LSB = 16;
  localparam int ISP_STARTED = 31;
  localparam int BUILD_BAND_LSB = 16;
  localparam int BUILD_DEPTH_LSB = 24;
  localparam int BUILD_MESH_BITS = 8;
  localparam int BUILD_PIX_LSB = 16;
  localparam int ERR_LOW_BITS = 8;
  localparam int PACE_BITS = 2;

  // ==========================================================================
  // CSR front end
  // ==========================================================================
  logic                      wr_en;
  logic [WORD_ADDR_BITS-1:0] wr_addr;
  logic [ CSR_DATA_BITS-1:0] wr_data;
  logic [     STRB_BITS-1:0] wr_strb;
  logic                      wr_error;
  logic                      rd_en;
  logic [WORD_ADDR_BITS-1:0] rd_addr;
  logic [ CSR_DATA_BITS-1:0] rd_data;
  logic                      rd_error;

  fdb_ctrl_csr u_csr (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_csr_awvalid(i_csr_awvalid),
      .o_csr_awready(o_csr_awready),
      .i_csr_awaddr (i_csr_awaddr),
      .i_csr_wvalid (i_csr_wvalid),
      .o_csr_wready (o_csr_wready),
      .i_csr_wdata  (i_csr_wdata),
      .i_csr_wstrb  (i_csr_wstrb),
      .o_csr_bvalid (o_csr_bvalid),
      .i_csr_bready (i_csr_bready),
      .o_csr_bresp  (o_csr_bresp),
      .i_csr_arvalid(i_csr_arvalid),
      .o_csr_arready(o_csr_arready),
      .i_csr_araddr (i_csr_araddr),
      .o_csr_rvalid (o_csr_rvalid),
      .i_csr_rready (i_csr_rready),
      .o_csr_rdata  (o_csr_rdata),
      .o_csr_rresp  (o_csr_rresp),
      .o_wr_en      (wr_en),
      .o_wr_addr    (wr_addr),
      .o_wr_data    (wr_data),
      .o_wr_strb    (wr_strb),
      .i_wr_error   (wr_error),
      .o_rd_en      (rd_en),
      .o_rd_addr    (rd_addr),
      .i_rd_data    (rd_data),
      .i_rd_error   (rd_error)
  );

  // ==========================================================================
  // Staging registers
  // ==========================================================================
  job_t                     stage_job;
  logic                     stage_ok;
  logic                     stage_wr_hit;
  logic                     stage_rd_hit;
  logic [CSR_DATA_BITS-1:0] stage_rd_data;

  fdb_ctrl_stage u_stage (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_wr_en  (wr_en),
      .i_wr_addr(wr_addr),
      .i_wr_data(wr_data),
      .i_wr_strb(wr_strb),
      .o_wr_hit (stage_wr_hit),
      .i_rd_addr(rd_addr),
      .o_rd_hit (stage_rd_hit),
      .o_rd_data(stage_rd_data),
      .o_job    (stage_job),
      .o_job_ok (stage_ok)
  );

  // ==========================================================================
  // Control register decode
  // ==========================================================================
  function automatic logic system_hit(input logic [WORD_ADDR_BITS-1:0] word_addr);
    logic [CSR_ADDR_BITS-1:0] word;
    word = {word_addr, 2'b00};
    return (word <= CSR_MESH_STATUS) || (word == CSR_DONE_INFO) ||
           (word >= CSR_EYE0_ROWS && word <= CSR_BUILD_STRIP);
  endfunction

  logic                 wr_word_ctrl;
  logic                 push_req;
  logic                 clr_cnt;
  logic                 done_pop;
  logic [ IRQ_BITS-1:0] irq_w1c;
  logic [ ERR_BITS-1:0] err_w1c;
  logic [PACE_BITS-1:0] pace_w1c;
  logic                 enable_wr;

  always_comb begin
    logic [CSR_ADDR_BITS-1:0] word;
    word         = {wr_addr, 2'b00};
    wr_word_ctrl = wr_en && wr_strb[0] && (word == CSR_CTRL);
    push_req     = wr_word_ctrl && wr_data[CTRL_PUSH];
    clr_cnt      = wr_word_ctrl && wr_data[CTRL_CLR_CNT];
    done_pop     = wr_word_ctrl && wr_data[CTRL_DONE_POP];
    irq_w1c      = (wr_en && wr_strb[0] && word == CSR_IRQ_STATUS) ? wr_data[IRQ_BITS-1:0] : '0;
    pace_w1c     = (wr_en && wr_strb[0] && word == CSR_MESH_STATUS) ? wr_data[PACE_BITS-1:0] : '0;

    // ERR_FLAGS clears each byte of flags under its own strobe
    err_w1c      = '0;
    if (wr_en && word == CSR_ERR_FLAGS) begin
      if (wr_strb[0]) begin
        err_w1c[ERR_LOW_BITS-1:0] = wr_data[ERR_LOW_BITS-1:0];
      end
      if (wr_strb[1]) begin
        err_w1c[ERR_BITS-1:ERR_LOW_BITS] = wr_data[ERR_BITS-1:ERR_LOW_BITS];
      end
    end
    enable_wr = wr_en && wr_strb[0] && (word == CSR_IRQ_ENABLE);
    wr_error  = !(system_hit(wr_addr) || stage_wr_hit);
  end

  // ==========================================================================
  // Job queue
  // ==========================================================================
  logic [LEVEL_BITS-1:0] queue_level;
  logic                  queue_full;
  logic                  push_accept;
  logic                  push_full;
  logic                  push_bad;
  logic [  SEQ_BITS-1:0] seq_r;
  job_t                  push_job;

  // A take in the push cycle does not make room, the level before the take
  // decides.
  assign queue_full  = (int'(queue_level) == JOB_QUEUE_DEPTH);
  assign push_full   = push_req && queue_full;
  assign push_bad    = push_req && !stage_ok;
  assign push_accept = push_req && !queue_full && stage_ok;

  always_comb begin
    push_job     = stage_job;
    push_job.seq = seq_r;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      seq_r <= '0;
    end else if (push_accept) begin
      seq_r <= seq_r + 1'b1;
    end
  end

  fdb_ctrl_queue u_queue (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_push     (push_accept),
      .i_job      (push_job),
      .o_level    (queue_level),
      .o_job_valid(o_job_valid),
      .o_job      (o_job),
      .i_job_take (i_job_take)
  );

  // ==========================================================================
  // ISP counters
  // ==========================================================================
  logic [1:0][1:0] isp_short;

  for (genvar r = 0; r < 2; r++) begin : g_isp
    logic [1:0]               bank_valid;
    logic [1:0][SEQ_BITS-1:0] bank_frame;
    logic [1:0][DIM_BITS-1:0] bank_height;

    for (genvar b = 0; b < 2; b++) begin : g_bank
      assign bank_valid[b]  = i_bank[b].valid;
      assign bank_frame[b]  = i_bank[b].job.isp_frame[r];
      assign bank_height[b] = i_bank[b].job.height;
    end

    fdb_ctrl_isp #(
        .ROWS_BITS(ISP_ROWS_BITS)
    ) u_isp (
        .i_clk        (i_clk),
        .i_rst_n      (i_rst_n),
        .i_frame_start(i_isp_frame_start[r]),
        .i_row_done   (i_isp_row_done[r]),
        .i_bank_valid (bank_valid),
        .i_bank_frame (bank_frame),
        .i_bank_height(bank_height),
        .o_started    (o_isp_started[r]),
        .o_frame      (o_isp_frame[r]),
        .o_rows       (o_isp_rows[r]),
        .o_short      (isp_short[r])
    );
  end

  // ==========================================================================
  // Frame flags per bank
  // ==========================================================================
  fflags_t [1:0] fflags_r;
  fflags_t [1:0] fflags_event;
  logic          take_bank;

  assign take_bank = o_job.seq[0];

  always_comb begin
    for (int b = 0; b < 2; b++) begin
      fflags_event[b]           = '0;
      fflags_event[b].rd_err    = i_rd_err && (i_rd_err_bank == b[0]);
      fflags_event[b].wr_err    = i_wr_err && (i_wr_err_bank == b[0]);
      fflags_event[b].isp_short = isp_short[0][b] || isp_short[1][b];
      fflags_event[b].pose      = i_pose_event && (i_pose_bank == b[0]);
      fflags_event[b].band_drop = |(i_band_drop & ~(i_band_drop_bank ^{4{b[0]}}));
      fflags_event[b].win_drop  = |(i_win_drop & ~(i_win_drop_bank ^{4{b[0]}}));
      fflags_event[b].mesh      = |(i_mesh_flag & ~(i_mesh_flag_bank ^{2{b[0]}}));
      fflags_event[b].mesh_pace = |(i_mesh_pace & ~(i_mesh_pace_bank ^{2{b[0]}}));
    end
  end

  // A take clears the flags of the bank it will fill. Events tagged with that
  // bank in the same cycle belong to the frame already completed there.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fflags_r <= '0;
    end else begin
      for (int b = 0; b < 2; b++) begin
        if (i_job_take && take_bank == b[0]) begin
          fflags_r[b] <= '0;
        end else begin
          fflags_r[b] <= fflags_r[b] | fflags_event[b];
        end
      end
    end
  end

  // ==========================================================================
  // Completion FIFO
  // ==========================================================================
  logic                   done_valid;
  logic    [SEQ_BITS-1:0] done_seq;
  fflags_t                done_flags;
  logic                   done_overflow;

  fdb_ctrl_done u_done (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_push    (i_frame_done),
      .i_seq     (i_frame_done_seq),
      .i_flags   (fflags_r[i_frame_done_bank] | fflags_event[i_frame_done_bank]),
      .i_pop     (done_pop),
      .o_valid   (done_valid),
      .o_seq     (done_seq),
      .o_flags   (done_flags),
      .o_overflow(done_overflow)
  );

  // ==========================================================================
  // Error flags and interrupts
  // ==========================================================================
  logic [ ERR_BITS-1:0] err_r;
  logic [ ERR_BITS-1:0] err_set;
  logic [ IRQ_BITS-1:0] irq_r;
  logic [ IRQ_BITS-1:0] irq_set;
  logic [ IRQ_BITS-1:0] enable_r;
  logic [PACE_BITS-1:0] pace_r;
  logic                 isp_short_any;

  assign isp_short_any = |isp_short;

  always_comb begin
    err_set                  = '0;
    err_set[ERR_RD]          = i_rd_err;
    err_set[ERR_WR]          = i_wr_err;
    err_set[ERR_PUSH_FULL]   = push_full;
    err_set[ERR_PUSH_BAD]    = push_bad;
    err_set[ERR_ISP_SHORT]   = isp_short_any;
    err_set[ERR_POSE]        = i_pose_event;
    err_set[ERR_BAND_DROP]   = |i_band_drop;
    err_set[ERR_WIN_DROP]    = |i_win_drop;
    err_set[ERR_MESH]        = |i_mesh_flag;

    // ERROR follows the error flags as a level, so clearing it only takes
    // effect once every error flag has been cleared.
    irq_set                  = '0;
    irq_set[IRQ_FRAME_DONE]  = i_frame_done;
    irq_set[IRQ_QUEUE_SPACE] = queue_full && i_job_take;
    irq_set[IRQ_ERROR]       = (err_r != '0) || (err_set != '0);
    irq_set[IRQ_POSE]        = i_pose_event;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      err_r    <= '0;
      irq_r    <= '0;
      enable_r <= '0;
      pace_r   <= '0;
    end else begin
      err_r  <= (err_r & ~err_w1c) | err_set;
      irq_r  <= (irq_r & ~irq_w1c) | irq_set;
      pace_r <= (pace_r & ~pace_w1c) | i_mesh_pace;
      if (enable_wr) begin
        enable_r <= wr_data[IRQ_BITS-1:0];
      end
    end
  end

  assign o_irq = i_rst_n && |(irq_r & enable_r);

  // ==========================================================================
  // Counters
  // ==========================================================================
  logic [CNT_NUM-1:0][CNT_BITS-1:0] count_r;
  logic [CNT_NUM-1:0][INC_BITS-1:0] count_inc;

  function automatic logic [INC_BITS-1:0] ones(input logic [3:0] bits);
    return INC_BITS'(bits[0]) + INC_BITS'(bits[1]) + INC_BITS'(bits[2]) + INC_BITS'(bits[3]);
  endfunction

  // Only the low bits add the increment. The upper bits choose between their
  // value and its successor, both formed from the register alone.
  function automatic logic [CNT_BITS-1:0] add_sat(input logic [CNT_BITS-1:0] value,
                                                  input logic [INC_BITS-1:0] inc);
    logic [           INC_BITS:0] low;
    logic [CNT_BITS-INC_BITS-1:0] high;
    logic [CNT_BITS-INC_BITS-1:0] high_next;
    low       = {1'b0, value[INC_BITS-1:0]} + (INC_BITS + 1)'(inc);
    high      = value[CNT_BITS-1:INC_BITS];
    high_next = high + 1'b1;
    if (low[INC_BITS] && (&high)) begin
      return '1;
    end
    return {low[INC_BITS] ? high_next : high, low[INC_BITS-1:0]};
  endfunction

  // Events and the clear are registered before the count, so every counter
  // runs one cycle behind its events. A clear still wins over the events of
  // its own write cycle. Each counter has its own copy of the clear, which
  // would otherwise drive every counter bit from one register.
  logic [        3:0] band_drop_r;
  logic [        3:0] win_drop_r;
  logic [        3:0] mesh_drop_r;
  logic               rd_err_r;
  logic               wr_err_r;
  logic               refused_r;
  logic               frame_done_r;
  (* keep *)
  logic [CNT_NUM-1:0] clr_cnt_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      band_drop_r  <= '0;
      win_drop_r   <= '0;
      mesh_drop_r  <= '0;
      rd_err_r     <= 1'b0;
      wr_err_r     <= 1'b0;
      refused_r    <= 1'b0;
      frame_done_r <= 1'b0;
      clr_cnt_r    <= '0;
    end else begin
      band_drop_r  <= i_band_drop;
      win_drop_r   <= i_win_drop;
      mesh_drop_r  <= i_mesh_drop;
      rd_err_r     <= i_rd_err;
      wr_err_r     <= i_wr_err;
      refused_r    <= push_req && !push_accept;
      frame_done_r <= i_frame_done;
      clr_cnt_r    <= {CNT_NUM{clr_cnt}};
    end
  end

  always_comb begin
    count_inc              = '0;
    count_inc[CNT_BAND]    = ones(band_drop_r);
    count_inc[CNT_WIN]     = ones(win_drop_r);
    count_inc[CNT_RD_ERR]  = INC_BITS'(rd_err_r);
    count_inc[CNT_WR_ERR]  = INC_BITS'(wr_err_r);
    count_inc[CNT_REFUSED] = INC_BITS'(refused_r);
    count_inc[CNT_FRAMES]  = INC_BITS'(frame_done_r);
    count_inc[CNT_MESH]    = ones(mesh_drop_r);
  end

  always_ff @(posedge i_clk) begin
    for (int c = 0; c < CNT_NUM; c++) begin
      if (!i_rst_n || clr_cnt_r[c]) begin
        count_r[c] <= '0;
      end else begin
        count_r[c] <= add_sat(count_r[c], count_inc[c]);
      end
    end
  end

  // ==========================================================================
  // Register read
  // ==========================================================================
  logic [CSR_DATA_BITS-1:0] system_rd_data;

  always_comb begin
    logic [CSR_ADDR_BITS-1:0] word;
    word           = {rd_addr, 2'b00};
    system_rd_data = '0;
    unique case (word)
      CSR_ID:          system_rd_data = FDB_ID;
      CSR_BUILD: begin
        system_rd_data[15:0]               = 16'(MAX_WIDTH);
        system_rd_data[BUILD_BAND_LSB+:8]  = 8'(BAND);
        system_rd_data[BUILD_DEPTH_LSB+:4] = 4'(DEPTH_BITS);
      end
      CSR_STATUS: begin
        system_rd_data[LEVEL_BITS-1:0] = queue_level;
        system_rd_data[STATUS_FULL] = queue_full;
        system_rd_data[STATUS_IDLE]     = (queue_level == '0) && !i_busy &&
                                          !i_bank[0].valid && !i_bank[1].valid;
        system_rd_data[STATUS_BANK0] = i_bank[0].valid;
        system_rd_data[STATUS_BANK1] = i_bank[1].valid;
        system_rd_data[STATUS_DONE] = done_valid;
      end
      CSR_IRQ_STATUS:  system_rd_data[IRQ_BITS-1:0] = irq_r;
      CSR_IRQ_ENABLE:  system_rd_data[IRQ_BITS-1:0] = enable_r;
      CSR_ERR_FLAGS:   system_rd_data[ERR_BITS-1:0] = err_r;
      CSR_JOB_SEQ:     system_rd_data[SEQ_BITS-1:0] = seq_r;
      CSR_CNT_BAND:    system_rd_data = count_r[CNT_BAND];
      CSR_CNT_WIN:     system_rd_data = count_r[CNT_WIN];
      CSR_CNT_RD_ERR:  system_rd_data = count_r[CNT_RD_ERR];
      CSR_CNT_WR_ERR:  system_rd_data = count_r[CNT_WR_ERR];
      CSR_CNT_REFUSED: system_rd_data = count_r[CNT_REFUSED];
      CSR_CNT_FRAMES:  system_rd_data = count_r[CNT_FRAMES];
      CSR_CNT_MESH:    system_rd_data = count_r[CNT_MESH];
      CSR_MESH_STATUS: system_rd_data[PACE_BITS-1:0] = pace_r;
      CSR_DONE_INFO: begin
        system_rd_data[SEQ_BITS-1:0]               = done_valid ? done_seq : '0;
        system_rd_data[DONE_FLAGS_LSB+:FFLAG_BITS] = done_valid ? done_flags : '0;
        system_rd_data[DONE_OVERFLOW]              = done_overflow;
        system_rd_data[DONE_VALID]                 = done_valid;
      end
      CSR_EYE0_ROWS:   system_rd_data = {i_eye_seq[0], i_eye_rows[0]};
      CSR_EYE1_ROWS:   system_rd_data = {i_eye_seq[1], i_eye_rows[1]};
      CSR_ISP0: begin
        system_rd_data[SEQ_BITS-1:0]                = o_isp_frame[0];
        system_rd_data[ISP_ROWS_LSB+:ISP_ROWS_BITS] = o_isp_rows[0][ISP_ROWS_BITS-1:0];
        system_rd_data[ISP_STARTED]                 = o_isp_started[0];
      end
      CSR_ISP1: begin
        system_rd_data[SEQ_BITS-1:0]                = o_isp_frame[1];
        system_rd_data[ISP_ROWS_LSB+:ISP_ROWS_BITS] = o_isp_rows[1][ISP_ROWS_BITS-1:0];
        system_rd_data[ISP_STARTED]                 = o_isp_started[1];
      end
      CSR_BUILD_MESH:  system_rd_data[BUILD_MESH_BITS-1:0] = BUILD_MESH_BITS'(MESH_ROWS);
      CSR_BUILD_STRIP: begin
        system_rd_data[15:0]              = 16'(STRIP_MIN);
        system_rd_data[BUILD_PIX_LSB+:16] = 16'(STRIP_PIX_MIN);
      end
      default:         ;
    endcase

    rd_error = !(system_hit(rd_addr) || stage_rd_hit);
    rd_data  = stage_rd_hit ? stage_rd_data : system_rd_data;
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================
`ifndef SYNTHESIS
  a_rd_single :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) rd_en |=> !rd_en)
  else $error("register read issued on consecutive cycles");
  a_push_exclusive :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) push_accept |-> !(push_full || push_bad))
  else $error("accepted push also refused");
  a_irq_level :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_irq == |(irq_r & enable_r))
  else $error("interrupt output disagrees with status and enable");
  a_err_sticky :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ((err_w1c == '0) |=> ((err_r & $past(
      err_r
  )) == $past(
      err_r
  ))))
  else $error("error flag cleared without a write");
  a_pace_sticky :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (pace_w1c == '0) |=> ((pace_r & $past(
      pace_r
  )) == $past(
      pace_r
  )))
  else $error("pace flag cleared without a write");
  a_count_monotonic :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !clr_cnt_r[CNT_FRAMES] && !clr_cnt_r[CNT_BAND] |=> (count_r[CNT_FRAMES] >= $past(
      count_r[CNT_FRAMES]
  ) && count_r[CNT_BAND] >= $past(
      count_r[CNT_BAND]
  )))
  else $error("counter decreased without a clear");
  a_frame_done_bank :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_frame_done |-> (i_frame_done_seq[0] == i_frame_done_bank))
  else $error("frame done bank is not the sequence parity");
`endif

endmodule
