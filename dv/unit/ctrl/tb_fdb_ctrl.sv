// ============================================================================
// tb_fdb_ctrl.sv : control unit testbench with register model
// ============================================================================

module tb_fdb_ctrl;
  import fdb_pkg::*;

  // ==========================================================================
  // Clock, reset and device
  // ==========================================================================
  localparam int PERIOD = 10;
  localparam int WATCHDOG = 400000;
  localparam int ROWS_MAX = 'h7FFF;
  localparam int JOB_LOAD = 2;  // cycles a queued job waits for its offer

  logic clk;
  logic rst_n;

  initial begin
    clk   = 1'b0;
    rst_n = 1'b0;
    forever #(PERIOD / 2) clk = !clk;
  end

  logic                                    csr_awvalid;
  logic                                    csr_awready;
  logic  [CSR_ADDR_BITS-1:0]               csr_awaddr;
  logic                                    csr_wvalid;
  logic                                    csr_wready;
  logic  [CSR_DATA_BITS-1:0]               csr_wdata;
  logic  [              3:0]               csr_wstrb;
  logic                                    csr_bvalid;
  logic                                    csr_bready;
  logic  [              1:0]               csr_bresp;
  logic                                    csr_arvalid;
  logic                                    csr_arready;
  logic  [CSR_ADDR_BITS-1:0]               csr_araddr;
  logic                                    csr_rvalid;
  logic                                    csr_rready;
  logic  [CSR_DATA_BITS-1:0]               csr_rdata;
  logic  [              1:0]               csr_rresp;
  logic  [              1:0]               isp_frame_start;
  logic  [              1:0]               isp_row_done;
  logic  [              1:0]               isp_started;
  logic  [              1:0][SEQ_BITS-1:0] isp_frame;
  logic  [              1:0][        15:0] isp_rows;
  logic                                    job_valid;
  job_t                                    job;
  logic                                    job_take;
  bank_t [              1:0]               bank;
  logic                                    busy;
  logic                                    pose_event;
  logic                                    pose_bank;
  logic                                    rd_err;
  logic                                    rd_err_bank;
  logic                                    wr_err;
  logic                                    wr_err_bank;
  logic  [              3:0]               band_drop;
  logic  [              3:0]               band_drop_bank;
  logic  [              3:0]               win_drop;
  logic  [              3:0]               win_drop_bank;
  logic  [              3:0]               mesh_drop;
  logic  [              3:0]               mesh_drop_bank;
  logic  [              1:0]               mesh_flag;
  logic  [              1:0]               mesh_flag_bank;
  logic  [              1:0]               mesh_pace;
  logic  [              1:0]               mesh_pace_bank;
  logic                                    frame_done;
  logic  [     SEQ_BITS-1:0]               frame_done_seq;
  logic                                    frame_done_bank;
  logic  [              1:0][        15:0] eye_rows;
  logic  [              1:0][SEQ_BITS-1:0] eye_seq;
  logic                                    irq;

  fdb_ctrl u_dut (
      .i_clk            (clk),
      .i_rst_n          (rst_n),
      .i_csr_awvalid    (csr_awvalid),
      .o_csr_awready    (csr_awready),
      .i_csr_awaddr     (csr_awaddr),
      .i_csr_awprot     (3'b000),
      .i_csr_wvalid     (csr_wvalid),
      .o_csr_wready     (csr_wready),
      .i_csr_wdata      (csr_wdata),
      .i_csr_wstrb      (csr_wstrb),
      .o_csr_bvalid     (csr_bvalid),
      .i_csr_bready     (csr_bready),
      .o_csr_bresp      (csr_bresp),
      .i_csr_arvalid    (csr_arvalid),
      .o_csr_arready    (csr_arready),
      .i_csr_araddr     (csr_araddr),
      .i_csr_arprot     (3'b000),
      .o_csr_rvalid     (csr_rvalid),
      .i_csr_rready     (csr_rready),
      .o_csr_rdata      (csr_rdata),
      .o_csr_rresp      (csr_rresp),
      .i_isp_frame_start(isp_frame_start),
      .i_isp_row_done   (isp_row_done),
      .o_isp_started    (isp_started),
      .o_isp_frame      (isp_frame),
      .o_isp_rows       (isp_rows),
      .o_job_valid      (job_valid),
      .o_job            (job),
      .i_job_take       (job_take),
      .i_bank           (bank),
      .i_busy           (busy),
      .i_pose_event     (pose_event),
      .i_pose_bank      (pose_bank),
      .i_rd_err         (rd_err),
      .i_rd_err_bank    (rd_err_bank),
      .i_wr_err         (wr_err),
      .i_wr_err_bank    (wr_err_bank),
      .i_band_drop      (band_drop),
      .i_band_drop_bank (band_drop_bank),
      .i_win_drop       (win_drop),
      .i_win_drop_bank  (win_drop_bank),
      .i_mesh_drop      (mesh_drop),
      .i_mesh_drop_bank (mesh_drop_bank),
      .i_mesh_flag      (mesh_flag),
      .i_mesh_flag_bank (mesh_flag_bank),
      .i_mesh_pace      (mesh_pace),
      .i_mesh_pace_bank (mesh_pace_bank),
      .i_frame_done     (frame_done),
      .i_frame_done_seq (frame_done_seq),
      .i_frame_done_bank(frame_done_bank),
      .i_eye_rows       (eye_rows),
      .i_eye_seq        (eye_seq),
      .o_irq            (irq)
  );

  // ==========================================================================
  // Results
  // ==========================================================================
  int passed = 0;
  int failed = 0;
  int cycle = 0;

  function automatic void check(input bit ok, input string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      $display("[%0d] FAIL %s", cycle, what);
    end
  endfunction

  // ==========================================================================
  // Register map as the model sees it
  // ==========================================================================
  typedef enum int {
    K_NONE,
    K_RO,
    K_RW,
    K_W1C,
    K_WO
  } kind_e;

  localparam int A_ID = 'h000, A_BUILD = 'h004, A_CTRL = 'h008, A_STATUS = 'h00C;
  localparam int A_IRQ_STATUS = 'h010, A_IRQ_ENABLE = 'h014, A_ERR_FLAGS = 'h018;
  localparam int A_JOB_SEQ = 'h01C, A_CNT = 'h020, A_MESH_STATUS = 'h03C, A_DONE_INFO = 'h040;
  localparam int A_EYE0 = 'h048, A_EYE1 = 'h04C, A_ISP0 = 'h050, A_ISP1 = 'h054;
  localparam int A_BUILD_MESH = 'h058, A_BUILD_STRIP = 'h05C;
  localparam int A_CAM = 'h100, A_NEAR = 'h200, A_FAR = 'h204, A_SIZE = 'h208;
  localparam int A_BLEND = 'h20C, A_BG = 'h210, A_HOLE = 'h214, A_ISP_FRAME = 'h218;
  localparam int A_PLANE = 'h220, A_OUT_SIZE = 'h2E0, A_MESH = 'h2E4;
  localparam int A_STRIP = 'h2E8, A_POSE = 'h2EC, POSE_WORDS = 4;
  localparam int PLANES = 12;
  localparam int IMAGE_PLANES = 10;
  localparam int COUNTERS = 7;
  localparam int ERR_ALL = 'h1FF;

  // Counter order by offset: band, window, read error, write error, refused, frames, mesh
  localparam int C_BAND = 0, C_WIN = 1, C_RD = 2, C_WR = 3, C_REF = 4, C_FRAMES = 5, C_MESH = 6;

  // Strip limits of the build, from the rules of the interface document
  localparam int STRIP_SPAN_ROWS = `FDB_MESH_ROWS + 4 + 2 * BAND + 2;
  localparam int STRIP_ROWS_TOP = 2048;
  localparam int STRIP_PIXELS = 4096;
  localparam int STRIP_OFF_LOG2 = 11;

  function automatic int strip_min_rows();
    int rows = 1;
    while (rows < STRIP_SPAN_ROWS) rows *= 2;
    return rows;
  endfunction

  localparam int STRIP_MIN_ROWS = strip_min_rows();

  function automatic kind_e reg_kind(input int addr);
    int a = addr & 'hFFC;
    if (a == A_ID || a == A_BUILD || a == A_STATUS || a == A_JOB_SEQ) return K_RO;
    if (a >= A_CNT && a < A_CNT + 4 * COUNTERS) return K_RO;
    if (a == A_DONE_INFO || a == A_EYE0 || a == A_EYE1 || a == A_ISP0 || a == A_ISP1) return K_RO;
    if (a == A_BUILD_MESH || a == A_BUILD_STRIP) return K_RO;
    if (a == A_CTRL) return K_WO;
    if (a == A_IRQ_STATUS || a == A_ERR_FLAGS || a == A_MESH_STATUS) return K_W1C;
    if (a == A_IRQ_ENABLE) return K_RW;
    if (a >= A_CAM && a < A_CAM + 4 * 'h40) return K_RW;
    if (a >= A_NEAR && a <= A_ISP_FRAME) return K_RW;
    if (a >= A_PLANE && a < A_PLANE + PLANES * 'h10 && (a & 'hC) != 'hC) return K_RW;
    if (a == A_OUT_SIZE || a == A_MESH) return K_RW;
    if (a == A_STRIP || (a >= A_POSE && a < A_POSE + 4 * POSE_WORDS)) return K_RW;
    return K_NONE;
  endfunction

  // Implemented bits of a read-write register
  function automatic bit [31:0] rw_mask(input int addr);
    int a = addr & 'hFFC;
    if (a == A_IRQ_ENABLE) return 32'hF;
    if (a == A_BLEND || a == A_BG) return 32'h00FF_FFFF;
    if (a == A_HOLE) return 32'h73;
    if (a == A_MESH) return 32'h1;
    if (a == A_STRIP) return 32'hFFFF_0001;
    if (a >= A_POSE && a < A_POSE + 4 * POSE_WORDS) return ((a - A_POSE) % 8 == 4) ? 32'hFF : '1;
    if (a >= A_PLANE && (a & 'hC) == 'h4) return 32'hFF;
    return 32'hFFFF_FFFF;
  endfunction

  function automatic bit [31:0] strobe_mask(input bit [3:0] strb);
    return {{8{strb[3]}}, {8{strb[2]}}, {8{strb[1]}}, {8{strb[0]}}};
  endfunction

  // ==========================================================================
  // Model state
  // ==========================================================================
  bit   [31:0] m_stage     [int];
  job_t        m_queue     [       $];
  bit   [15:0] m_seq;
  bit   [ 3:0] m_irq;
  bit   [ 3:0] m_enable;
  bit   [ 8:0] m_err;
  bit   [ 1:0] m_pace;
  bit   [31:0] m_count     [COUNTERS];
  int          m_count_inc [COUNTERS];
  bit          m_count_clr;
  bit   [23:0] m_done      [       $];
  bit          m_overflow;
  bit   [ 7:0] m_fflags    [       2];
  bit          m_started   [       2];
  bit   [15:0] m_frame     [       2];
  int          m_rows      [       2];
  int          m_job_wait;

  // Cover counts of the collisions and corner cases
  int cov_push_take_full, cov_push_take_room, cov_w1c_irq, cov_w1c_err;
  int cov_read_incr, cov_clr_incr, cov_pop_empty, cov_overflow, cov_full_pop_push;
  int cov_isp_short, cov_row_before_start, cov_start_with_row, cov_reset_aw;
  int cov_reset_w, cov_reset_b, cov_reset_r, cov_first_access, cov_take_flag_clear;
  int cov_push_bad, cov_push_full, cov_queue_space, cov_irq_masked, cov_unmapped;
  int cov_partial, cov_mesh_accept, cov_mesh_refuse, cov_mesh_garbage, cov_mesh_drop4;
  int cov_w1c_pace, cov_mesh_done;

  function automatic void model_reset();
    m_stage.delete();
    m_queue.delete();
    m_done.delete();
    m_seq      = '0;
    m_irq      = '0;
    m_enable   = '0;
    m_err      = '0;
    m_pace     = '0;
    m_overflow = 1'b0;
    m_job_wait = 0;
    for (int i = 0; i < COUNTERS; i++) begin
      m_count[i]     = '0;
      m_count_inc[i] = 0;
    end
    m_count_clr = 1'b0;
    for (int i = 0; i < 2; i++) begin
      m_fflags[i]  = '0;
      m_started[i] = 1'b0;
      m_frame[i]   = '0;
      m_rows[i]    = 0;
    end
  endfunction

  function automatic bit [31:0] stage_word(input int addr);
    return m_stage.exists(addr) ? m_stage[addr] : 32'h0;
  endfunction

  function automatic bit [39:0] pose_base(input int r);
    return {stage_word(A_POSE + 8 * r + 4) [7:0], stage_word(A_POSE + 8 * r)};
  endfunction

  // Strip counts of a job, log2(STRIP_ROWS) and NS = max(1, H / STRIP_ROWS),
  // or 11 and 1 with strips off
  function automatic int strip_log2_of(input bit enable, input int rows);
    int log2 = 0;
    if (!enable) return STRIP_OFF_LOG2;
    while ((1 << log2) < rows) log2++;
    return log2;
  endfunction

  function automatic int strip_count(input bit enable, input int rows, input int height);
    if (!enable || rows == 0 || height < rows) return 1;
    return height / rows;
  endfunction

  // Job as the staging registers describe it
  function automatic job_t model_job(input bit [15:0] seq);
    job_t result;
    result     = '0;
    result.seq = seq;
    for (int c = 0; c < 4; c++) begin
      int base = A_CAM + 'h40 * c;
      result.cam[c].fx = stage_word(base);
      result.cam[c].fy = stage_word(base + 4);
      result.cam[c].cx = stage_word(base + 8);
      result.cam[c].cy = stage_word(base + 12);
      for (int k = 0; k < 9; k++) result.cam[c].rot[k] = stage_word(base + 'h10 + 4 * k);
      for (int k = 0; k < 3; k++) result.cam[c].trans[k] = stage_word(base + 'h34 + 4 * k);
    end
    result.near_mm      = stage_word(A_NEAR);
    result.far_mm       = stage_word(A_FAR);
    result.width        = stage_word(A_SIZE) [15:0];
    result.height       = stage_word(A_SIZE) [31:16];
    result.blend_thr    = stage_word(A_BLEND) [23:0];
    result.bg_thr       = stage_word(A_BG) [23:0];
    result.expand       = stage_word(A_HOLE) [1:0];
    result.narrow       = stage_word(A_HOLE) [6:4];
    result.isp_frame[0] = stage_word(A_ISP_FRAME) [15:0];
    result.isp_frame[1] = stage_word(A_ISP_FRAME) [31:16];
    result.mesh_en      = stage_word(A_MESH) [0];
    if (result.mesh_en) begin
      result.out_width  = stage_word(A_OUT_SIZE) [15:0];
      result.out_height = stage_word(A_OUT_SIZE) [31:16];
    end else begin
      result.out_width  = result.width;
      result.out_height = result.height;
    end
    for (int p = 0; p < PLANES; p++) begin
      result.plane[p].addr = {
        stage_word(A_PLANE + 'h10 * p + 4) [7:0], stage_word(A_PLANE + 'h10 * p)
      };
      result.plane[p].stride = stage_word(A_PLANE + 'h10 * p + 8);
    end
    result.strip_en = stage_word(A_STRIP) [0];
    for (int r = 0; r < 2; r++) result.pose_addr[r] = pose_base(r);
    result.strip_log2 =
        STRIP_LOG2_BITS'(strip_log2_of(result.strip_en, stage_word(A_STRIP) [31:16]));
    result.strips = STRIP_IDX_BITS
        '(strip_count(result.strip_en, stage_word(A_STRIP) [31:16], int'(result.height)));
    return result;
  endfunction

  function automatic bit model_job_ok();
    bit     ok = 1'b1;
    longint width = longint'(stage_word(A_SIZE)) & 'hFFFF;
    longint height = longint'(stage_word(A_SIZE)) >> 16;
    longint near_v = longint'(stage_word(A_NEAR));
    longint far_v = longint'(stage_word(A_FAR));
    longint narrow = (longint'(stage_word(A_HOLE)) >> 4) & 7;
    bit     mesh = stage_word(A_MESH) [0];
    longint out_width = longint'(stage_word(A_OUT_SIZE)) & 'hFFFF;
    longint out_height = longint'(stage_word(A_OUT_SIZE)) >> 16;
    if (width % 64 != 0 || width < 64 || width > longint'(MAX_WIDTH)) ok = 1'b0;
    if (height % 2 != 0 || height < 2 || height > longint'(MAX_HEIGHT)) ok = 1'b0;
    for (int p = 0; p < PLANES; p++) begin
      longint lo = longint'(stage_word(A_PLANE + 'h10 * p));
      longint stride = longint'(stage_word(A_PLANE + 'h10 * p + 8));
      longint row_bytes = (p < IMAGE_PLANES) ? 2 * width : 8 * (out_width / 32 + 1);
      if (p >= IMAGE_PLANES && !mesh) continue;
      if (lo % 256 != 0 || stride % 256 != 0 || stride < row_bytes) ok = 1'b0;
    end
    if (mesh) begin
      if (out_width % 64 != 0 || out_width < 64 || out_width > width) ok = 1'b0;
      if (out_height % 2 != 0 || out_height < 2 || out_height > height) ok = 1'b0;
    end
    if (near_v == 0 || near_v >= far_v) ok = 1'b0;
    if (narrow < 1 || narrow > 4) ok = 1'b0;
    for (int c = 0; c < 4; c++) begin
      longint fx = longint'(stage_word(A_CAM + 'h40 * c));
      longint fy = longint'(stage_word(A_CAM + 'h40 * c + 4));
      if (fx < 64 * 65536 || fx > 8192 * 65536 || fy < 64 * 65536 || fy > 8192 * 65536) ok = 1'b0;
    end
    if (stage_word(A_STRIP) [0] && !strip_ok(int'(stage_word(A_STRIP) [31:16]), int'(width)))
      ok = 1'b0;
    return ok;
  endfunction

  // Checks of an enabled strip set
  function automatic bit strip_ok(input int rows, input int width);
    bit ok = 1'b1;
    if ($countones(rows) != 1 || rows < STRIP_MIN_ROWS || rows > STRIP_ROWS_TOP) ok = 1'b0;
    if (longint'(rows) * longint'(width) < longint'(STRIP_PIXELS)) ok = 1'b0;
    for (int r = 0; r < 2; r++) if (pose_base(r) % 256 != 0) ok = 1'b0;
    return ok;
  endfunction

  // ==========================================================================
  // Inputs of the current cycle, seen by the model
  // ==========================================================================
  typedef struct {
    bit [1:0]  frame_start;
    bit [1:0]  row_done;
    bit        take;
    bit [3:0]  band_drop;
    bit [3:0]  band_bank;
    bit [3:0]  win_drop;
    bit [3:0]  win_bank;
    bit [3:0]  mesh_drop;
    bit [3:0]  mesh_drop_bank;
    bit [1:0]  mesh_flag;
    bit [1:0]  mesh_flag_bank;
    bit [1:0]  mesh_pace;
    bit [1:0]  mesh_pace_bank;
    bit        rd_err;
    bit        rd_bank;
    bit        wr_err;
    bit        wr_bank;
    bit        pose;
    bit        pose_bank;
    bit        done;
    bit [15:0] done_seq;
  } events_t;

  function automatic bit [31:0] model_read(input int addr);
    int        a = addr & 'hFFC;
    bit [31:0] value = '0;
    unique case (reg_kind(
        a
    ))
      K_RW: value = (a == A_IRQ_ENABLE) ? 32'(m_enable) : stage_word(a);
      K_W1C: begin
        if (a == A_IRQ_STATUS) value = 32'(m_irq);
        else if (a == A_MESH_STATUS) value = 32'(m_pace);
        else value = 32'(m_err);
      end
      K_RO: begin
        if (a == A_ID) value = 32'h4644_4230;
        else if (a == A_BUILD) value = {4'h0, 4'(DEPTH_BITS), 8'(BAND), 16'(MAX_WIDTH)};
        else if (a == A_STATUS) begin
          value[2:0] = 3'(m_queue.size());
          value[3]   = (m_queue.size() == 4);
          value[4]   = (m_queue.size() == 0) && !busy && !bank[0].valid && !bank[1].valid;
          value[5]   = bank[0].valid;
          value[6]   = bank[1].valid;
          value[7]   = (m_done.size() != 0);
        end else if (a == A_JOB_SEQ) value = 32'(m_seq);
        else if (a >= A_CNT && a < A_CNT + 4 * COUNTERS) value = m_count[(a-A_CNT)/4];
        else if (a == A_BUILD_MESH) value = 32'(`FDB_MESH_ROWS);
        else if (a == A_BUILD_STRIP) value = {16'(STRIP_PIXELS), 16'(STRIP_MIN_ROWS)};
        else if (a == A_DONE_INFO) begin
          if (m_done.size() != 0) value = {1'b1, 7'h0, m_done[0]};
          value[30] = m_overflow;
        end else if (a == A_EYE0) value = {eye_seq[0], eye_rows[0]};
        else if (a == A_EYE1) value = {eye_seq[1], eye_rows[1]};
        else begin
          bit r = (a == A_ISP1);
          value = {m_started[r], 15'(m_rows[r]), m_frame[r]};
        end
      end
      default: value = '0;
    endcase
    return value;
  endfunction

  // One model cycle: the write committing now and every input event of the
  // cycle. A read sampling in this cycle has already taken its value.
  function automatic void model_step(input bit wr_commit, input int wr_addr,
                                     input bit [31:0] wr_data, input bit [3:0] wr_strb,
                                     input events_t ev);
    int        a = wr_addr & 'hFFC;
    bit        push = 1'b0;
    bit        clr = 1'b0;
    bit        pop = 1'b0;
    bit [ 3:0] irq_clear = '0;
    bit [ 8:0] err_clear = '0;
    bit [ 8:0] err_set = '0;
    bit [ 1:0] pace_clear = '0;
    bit [ 3:0] irq_set = '0;
    bit        full = (m_queue.size() == 4);
    bit        accept = 1'b0;
    bit        refuse = 1'b0;
    bit [ 7:0] flag_event                   [       2];
    bit [ 1:0] short_bank = '0;
    int        inc                          [COUNTERS];
    bit [31:0] mask;

    // Register write
    if (wr_commit) begin
      mask = strobe_mask(wr_strb);
      if (wr_strb != 4'hF && wr_strb != 4'h0) cov_partial++;
      if (reg_kind(a) == K_NONE) cov_unmapped++;
      if (a == A_CTRL && wr_strb[0]) begin
        push = wr_data[0];
        clr  = wr_data[1];
        pop  = wr_data[2];
      end
      if (a == A_IRQ_STATUS && wr_strb[0]) irq_clear = wr_data[3:0];
      if (a == A_ERR_FLAGS && wr_strb[0]) err_clear[7:0] = wr_data[7:0];
      if (a == A_ERR_FLAGS && wr_strb[1]) err_clear[8] = wr_data[8];
      if (a == A_MESH_STATUS && wr_strb[0]) pace_clear = wr_data[1:0];
    end

    // Push and take
    if (push) begin
      accept = !full && model_job_ok();
      refuse = !accept;
      if (stage_word(A_MESH) [0]) begin
        if (model_job_ok()) cov_mesh_accept++;
        else cov_mesh_refuse++;
      end
      if (full) begin
        err_set[2] = 1'b1;
        cov_push_full++;
      end
      if (!model_job_ok()) begin
        err_set[3] = 1'b1;
        cov_push_bad++;
      end
      if (ev.take) begin
        if (full) cov_push_take_full++;
        else cov_push_take_room++;
      end
    end

    // ISP counters and the short frame check
    for (int r = 0; r < 2; r++) begin
      int counted = m_rows[r];
      if (ev.row_done[r] && m_started[r] && counted < ROWS_MAX) counted++;
      if (ev.row_done[r] && !m_started[r]) cov_row_before_start++;
      if (ev.frame_start[r] && m_started[r]) begin
        if (ev.row_done[r]) cov_start_with_row++;
        for (int b = 0; b < 2; b++) begin
          if (bank[b].valid && bank[b].job.isp_frame[r] == m_frame[r] &&
              counted < int'(bank[b].job.height)) begin
            short_bank[b] = 1'b1;
            cov_isp_short++;
          end
        end
      end
      if (ev.frame_start[r]) begin
        if (m_started[r]) m_frame[r]++;
        m_started[r] = 1'b1;
        m_rows[r]    = 0;
      end else begin
        m_rows[r] = counted;
      end
    end

    // Events by bank, in DONE_INFO flag order
    for (int b = 0; b < 2; b++) begin
      flag_event[b]    = '0;
      flag_event[b][0] = ev.rd_err && ev.rd_bank == b[0];
      flag_event[b][1] = ev.wr_err && ev.wr_bank == b[0];
      flag_event[b][2] = short_bank[b];
      flag_event[b][3] = ev.pose && ev.pose_bank == b[0];
      for (int i = 0; i < 4; i++) begin
        if (ev.band_drop[i] && ev.band_bank[i] == b[0]) flag_event[b][4] = 1'b1;
        if (ev.win_drop[i] && ev.win_bank[i] == b[0]) flag_event[b][5] = 1'b1;
      end
      for (int e = 0; e < 2; e++) begin
        if (ev.mesh_flag[e] && ev.mesh_flag_bank[e] == b[0]) flag_event[b][6] = 1'b1;
        if (ev.mesh_pace[e] && ev.mesh_pace_bank[e] == b[0]) flag_event[b][7] = 1'b1;
      end
    end

    // Completion FIFO, the pop frees its entry first
    if (pop) begin
      if (m_done.size() == 0) cov_pop_empty++;
      else begin
        void'(m_done.pop_front());
        m_overflow = 1'b0;
        if (ev.done && m_done.size() == 3) cov_full_pop_push++;
      end
    end
    if (ev.done) begin
      bit       bank_of = ev.done_seq[0];
      bit [7:0] flags = m_fflags[bank_of] | flag_event[bank_of];
      if (flags[7:6] != 0) cov_mesh_done++;
      if (m_done.size() < 4) m_done.push_back({flags, ev.done_seq});
      else begin
        m_overflow = 1'b1;
        cov_overflow++;
      end
    end

    // Frame flags, a take clears the bank it fills
    for (int b = 0; b < 2; b++) begin
      if (ev.take && m_queue.size() != 0 && m_queue[0].seq[0] == b[0]) begin
        if (m_fflags[b] != '0) cov_take_flag_clear++;
        m_fflags[b] = '0;
      end else begin
        m_fflags[b] |= flag_event[b];
      end
    end

    // Error flags and interrupt status
    err_set[0] = ev.rd_err;
    err_set[1] = ev.wr_err;
    err_set[4] = |short_bank;
    err_set[5] = ev.pose;
    err_set[6] = |ev.band_drop;
    err_set[7] = |ev.win_drop;
    err_set[8] = |ev.mesh_flag;
    irq_set[0] = ev.done;
    irq_set[1] = full && ev.take;
    irq_set[2] = (m_err != 0) || (err_set != 0);
    irq_set[3] = ev.pose;
    if ((irq_clear & irq_set) != 0) cov_w1c_irq++;
    if ((err_clear & err_set) != 0) cov_w1c_err++;
    if ((pace_clear & ev.mesh_pace) != 0) cov_w1c_pace++;
    if ($countones(ev.mesh_drop) == 4) cov_mesh_drop4++;
    if (irq_set[1]) cov_queue_space++;
    m_err  = (m_err & ~err_clear) | err_set;
    m_irq  = (m_irq & ~irq_clear) | irq_set;
    m_pace = (m_pace & ~pace_clear) | ev.mesh_pace;
    if (wr_commit && a == A_IRQ_ENABLE && wr_strb[0]) m_enable = wr_data[3:0];

    // Counters, which take the events and the clear of the cycle before
    inc[C_BAND]   = $countones(ev.band_drop);
    inc[C_WIN]    = $countones(ev.win_drop);
    inc[C_RD]     = int'(ev.rd_err);
    inc[C_WR]     = int'(ev.wr_err);
    inc[C_REF]    = int'(refuse);
    inc[C_FRAMES] = int'(ev.done);
    inc[C_MESH]   = $countones(ev.mesh_drop);
    for (int i = 0; i < COUNTERS; i++) begin
      if (m_count_clr) begin
        if (m_count_inc[i] != 0) cov_clr_incr++;
        m_count[i] = '0;
      end else begin
        longint sum = longint'(m_count[i]) + longint'(m_count_inc[i]);
        m_count[i] = (sum > 64'hFFFF_FFFF) ? 32'hFFFF_FFFF : 32'(sum);
      end
      m_count_inc[i] = inc[i];
    end
    m_count_clr = clr;

    // Queue
    if (ev.take) void'(m_queue.pop_front());
    if (accept) begin
      m_queue.push_back(model_job(m_seq));
      m_seq++;
    end

    // Staging write last, a push sees the registers before it
    if (wr_commit && reg_kind(a) == K_RW && a != A_IRQ_ENABLE) begin
      m_stage[a] = ((stage_word(a) & ~mask) | (wr_data & mask)) & rw_mask(a);
    end
  endfunction

  // ==========================================================================
  // Bus agent and event driver
  // ==========================================================================
  typedef struct {
    int        id;
    int        addr;
    bit [31:0] data;
    bit [3:0]  strb;
    int        aw_delay;
    int        w_delay;
  } write_t;

  typedef struct {
    int id;
    int addr;
    int ar_delay;
  } read_t;

  write_t         wq                             [$];
  read_t          rq                             [$];
  int             next_id = 1;
  int             write_done_id = 0;
  int             read_done_id = 0;

  // Write channel state
  bit             w_busy;
  write_t         w_cur;
  bit             aw_done;
  bit             w_done;
  int             aw_wait;
  int             w_wait;
  int             commit_cycle = -1;
  bit             b_expected;
  bit      [ 1:0] b_resp_model;

  // Read channel state
  bit             r_busy;
  read_t          r_cur;
  bit             ar_done;
  int             ar_wait;
  int             sample_cycle = -1;
  bit             r_expected;
  bit      [31:0] r_data_model;
  bit      [ 1:0] r_resp_model;

  // Ready randomness in percent, zero delays for throughput runs
  int             ready_pct = 70;
  int             max_delay = 3;

  // Events
  events_t        ev;
  events_t        inject_next;
  events_t        inject_commit;
  events_t        inject_sample;
  bit             traffic = 1'b0;
  bit             take_enable = 1'b1;
  int             take_pct = 30;
  bit      [15:0] done_seq_next = '0;
  int             reset_cycles = 0;
  bit             first_cycle_after_reset = 1'b0;

  events_t        no_events;
  bit             inject_sample_used = 1'b0;

  function automatic bit events_any(input events_t x);
    return (x.frame_start != 0) || (x.row_done != 0) || (x.band_drop != 0) || (x.win_drop != 0) ||
           (x.mesh_drop != 0) || (x.mesh_flag != 0) || (x.mesh_pace != 0) ||
           x.rd_err || x.wr_err || x.pose || x.done || x.take;
  endfunction

  function automatic events_t merge_events(input events_t x, input events_t y);
    events_t result = x;
    result.frame_start |= y.frame_start;
    result.row_done |= y.row_done;
    result.take |= y.take;
    result.band_drop |= y.band_drop;
    result.band_bank |= y.band_bank;
    result.win_drop |= y.win_drop;
    result.win_bank |= y.win_bank;
    result.mesh_drop |= y.mesh_drop;
    result.mesh_drop_bank |= y.mesh_drop_bank;
    result.mesh_flag |= y.mesh_flag;
    result.mesh_flag_bank |= y.mesh_flag_bank;
    result.mesh_pace |= y.mesh_pace;
    result.mesh_pace_bank |= y.mesh_pace_bank;
    result.rd_err |= y.rd_err;
    result.rd_bank |= y.rd_bank;
    result.wr_err |= y.wr_err;
    result.wr_bank |= y.wr_bank;
    result.pose |= y.pose;
    result.pose_bank |= y.pose_bank;
    result.done |= y.done;
    return result;
  endfunction

  function automatic int rand_range(input int low, input int high);
    return low + int'($urandom_range(high - low));
  endfunction

  function automatic bit chance(input int pct);
    return int'($urandom_range(99)) < pct;
  endfunction

  task automatic drive_cycle();
    // Reset request
    if (reset_cycles > 0) begin
      rst_n = 1'b0;
      reset_cycles--;
    end else begin
      first_cycle_after_reset = !rst_n;
      rst_n                   = 1'b1;
    end

    // Write channel, nothing starts during reset
    if (rst_n && !w_busy && wq.size() != 0) begin
      w_cur   = wq.pop_front();
      w_busy  = 1'b1;
      aw_done = 1'b0;
      w_done  = 1'b0;
      aw_wait = (w_cur.aw_delay >= 0) ? w_cur.aw_delay : rand_range(0, max_delay);
      w_wait  = (w_cur.w_delay >= 0) ? w_cur.w_delay : rand_range(0, max_delay);
    end
    csr_awvalid = w_busy && !aw_done && aw_wait == 0;
    csr_awaddr  = csr_awvalid ? 12'(w_cur.addr) : 12'(rand_range(0, 4095));
    csr_wvalid  = w_busy && !w_done && w_wait == 0;
    csr_wdata   = csr_wvalid ? w_cur.data : $urandom;
    csr_wstrb   = csr_wvalid ? w_cur.strb : 4'($urandom);
    csr_bready  = chance(ready_pct);

    // Read channel
    if (rst_n && !r_busy && rq.size() != 0) begin
      r_cur   = rq.pop_front();
      r_busy  = 1'b1;
      ar_done = 1'b0;
      ar_wait = (r_cur.ar_delay >= 0) ? r_cur.ar_delay : rand_range(0, max_delay);
    end
    csr_arvalid = r_busy && !ar_done && ar_wait == 0;
    csr_araddr  = csr_arvalid ? 12'(r_cur.addr) : 12'(rand_range(0, 4095));
    csr_rready  = chance(ready_pct);

    // Events of this cycle
    ev          = no_events;
    if (traffic && rst_n) begin
      ev.frame_start = {chance(1), chance(1)};
      ev.row_done    = {chance(20), chance(20)};
      for (int i = 0; i < 4; i++) begin
        ev.band_drop[i] = chance(10);
        ev.band_bank[i] = chance(50);
        ev.win_drop[i] = chance(10);
        ev.win_bank[i] = chance(50);
        ev.mesh_drop[i] = chance(10);
        ev.mesh_drop_bank[i] = chance(50);
      end
      for (int e = 0; e < 2; e++) begin
        ev.mesh_flag[e]      = chance(2);
        ev.mesh_flag_bank[e] = chance(50);
        ev.mesh_pace[e]      = chance(2);
        ev.mesh_pace_bank[e] = chance(50);
      end
      ev.rd_err    = chance(3);
      ev.rd_bank   = chance(50);
      ev.wr_err    = chance(3);
      ev.wr_bank   = chance(50);
      ev.pose      = chance(2);
      ev.pose_bank = chance(50);
      ev.done      = chance(4);
    end
    ev          = merge_events(ev, inject_next);
    inject_next = no_events;
    if (rst_n && cycle == commit_cycle) begin
      ev            = merge_events(ev, inject_commit);
      inject_commit = no_events;
    end
    if (rst_n && cycle == sample_cycle) begin
      if (events_any(inject_sample)) inject_sample_used = 1'b1;
      ev            = merge_events(ev, inject_sample);
      inject_sample = no_events;
    end
    if (!rst_n) ev = no_events;

    // The generator takes only an offered job
    ev.take = job_valid && (ev.take || (traffic && take_enable && chance(take_pct)));
    if (ev.done) begin
      ev.done_seq = done_seq_next;
      done_seq_next++;
    end

    isp_frame_start = ev.frame_start;
    isp_row_done    = ev.row_done;
    job_take        = ev.take;
    band_drop       = ev.band_drop;
    band_drop_bank  = ev.band_bank;
    win_drop        = ev.win_drop;
    win_drop_bank   = ev.win_bank;
    mesh_drop       = ev.mesh_drop;
    mesh_drop_bank  = ev.mesh_drop_bank;
    mesh_flag       = ev.mesh_flag;
    mesh_flag_bank  = ev.mesh_flag_bank;
    mesh_pace       = ev.mesh_pace;
    mesh_pace_bank  = ev.mesh_pace_bank;
    rd_err          = ev.rd_err;
    rd_err_bank     = ev.rd_bank;
    wr_err          = ev.wr_err;
    wr_err_bank     = ev.wr_bank;
    pose_event      = ev.pose;
    pose_bank       = ev.pose_bank;
    frame_done      = ev.done;
    frame_done_seq  = ev.done ? ev.done_seq : 16'($urandom);
    frame_done_bank = ev.done ? ev.done_seq[0] : 1'b0;
  endtask

  function automatic void abort_all();
    if (w_busy) begin
      if (aw_done && !w_done) cov_reset_aw++;
      if (w_done && !aw_done) cov_reset_w++;
      if (b_expected) cov_reset_b++;
      write_done_id = w_cur.id;
    end
    if (r_busy) begin
      if (ar_done) cov_reset_r++;
      read_done_id = r_cur.id;
    end
    w_busy       = 1'b0;
    r_busy       = 1'b0;
    b_expected   = 1'b0;
    r_expected   = 1'b0;
    commit_cycle = -1;
    sample_cycle = -1;
  endfunction

  function automatic void sample_cycle_end();
    bit aw_hs = csr_awvalid && csr_awready;
    bit w_hs = csr_wvalid && csr_wready;
    bit ar_hs = csr_arvalid && csr_arready;
    bit commit_now;

    if (!rst_n) begin
      check(!(csr_awready || csr_wready || csr_arready || csr_bvalid || csr_rvalid || job_valid),
            "no handshake signal during reset");
      check(!irq, "no interrupt during reset");
      abort_all();
      model_reset();
      return;
    end

    if (first_cycle_after_reset && (csr_awvalid || csr_arvalid)) begin
      check(
          (!csr_awvalid || csr_awready) && (!csr_arvalid || csr_arready) &&
            (!csr_wvalid || csr_wready),
          "ready in the first cycle after reset");
      cov_first_access++;
    end

    // Response channels against the model
    check(csr_bvalid == b_expected, $sformatf("bvalid %0b expected %0b", csr_bvalid, b_expected));
    check(csr_rvalid == r_expected, $sformatf("rvalid %0b expected %0b", csr_rvalid, r_expected));
    check(irq == |(m_irq & m_enable), "interrupt level");
    if (m_irq != 0 && (m_irq & m_enable) == 0) cov_irq_masked++;
    for (int r = 0; r < 2; r++) begin
      check(
          isp_started[r] == m_started[r] && isp_frame[r] == m_frame[r] &&
            int'(isp_rows[r]) == m_rows[r],
          $sformatf("ISP outputs of reference %0d", r));
    end

    // Offered job against the head of the model queue. A job is offered
    // exactly JOB_LOAD cycles after the queue stops being empty or a take
    // leaves a job behind.
    if (job_valid) begin
      check(m_queue.size() != 0, "job offered from an empty queue");
      if (m_queue.size() != 0)
        check(job == m_queue[0], $sformatf("offered job seq %0d", m_queue[0].seq));
      check(m_job_wait == 0 || m_job_wait == JOB_LOAD, $sformatf(
            "job offered after %0d cycles", m_job_wait));
      m_job_wait = 0;
    end else if (m_queue.size() != 0) begin
      m_job_wait++;
      check(m_job_wait <= JOB_LOAD, "queued job not offered");
    end

    if (csr_bvalid && csr_bready) begin
      check(csr_bresp == b_resp_model, $sformatf("bresp %0d at 0x%03h", csr_bresp, w_cur.addr));
      write_done_id = w_cur.id;
      w_busy        = 1'b0;
      b_expected    = 1'b0;
    end
    if (csr_rvalid && csr_rready) begin
      check(csr_rdata == r_data_model && csr_rresp == r_resp_model, $sformatf(
            "read 0x%03h: 0x%08h/%0d expected 0x%08h/%0d",
            r_cur.addr,
            csr_rdata,
            csr_rresp,
            r_data_model,
            r_resp_model
            ));
      read_done_id = r_cur.id;
      r_busy       = 1'b0;
      r_expected   = 1'b0;
    end

    // Read sample: the registers as they stand in this cycle
    if (cycle == sample_cycle) begin
      if (inject_sample_used) cov_read_incr++;
      inject_sample_used = 1'b0;
      r_data_model       = (reg_kind(r_cur.addr) == K_NONE) ? 32'h0 : model_read(r_cur.addr);
      r_resp_model       = (reg_kind(r_cur.addr) == K_NONE) ? AXI_RESP_SLVERR : AXI_RESP_OKAY;
      r_expected         = 1'b1;
      sample_cycle       = -1;
    end

    // Write commit and every event of the cycle
    commit_now = (cycle == commit_cycle);
    if (commit_now) begin
      b_resp_model = (reg_kind(w_cur.addr) == K_NONE) ? AXI_RESP_SLVERR : AXI_RESP_OKAY;
      b_expected   = 1'b1;
      commit_cycle = -1;
    end
    model_step(commit_now, w_cur.addr, w_cur.data, w_cur.strb, ev);

    // Handshakes of this cycle
    if (aw_hs) aw_done = 1'b1;
    else if (w_busy && !aw_done && aw_wait > 0) aw_wait--;
    if (w_hs) w_done = 1'b1;
    else if (w_busy && !w_done && w_wait > 0) w_wait--;
    if ((aw_hs || w_hs) && aw_done && w_done) commit_cycle = cycle + 1;
    if (ar_hs) begin
      ar_done      = 1'b1;
      sample_cycle = cycle + 1;
    end else if (r_busy && !ar_done && ar_wait > 0) ar_wait--;
  endfunction

  initial begin
    no_events     = '{default: '0};
    ev            = no_events;
    inject_next   = no_events;
    inject_commit = no_events;
    inject_sample = no_events;
    model_reset();
  end

  // One process drives every input after the clock edge and checks at the
  // falling edge, so the model never races the design.
  initial begin
    forever begin
      @(posedge clk);
      #1;
      cycle++;
      drive_cycle();
      @(negedge clk);
      sample_cycle_end();
      if (cycle > WATCHDOG) begin
        $display("tb_fdb_ctrl: watchdog at cycle %0d", cycle);
        $display("ctrl: %0d passed, %0d failed", passed, failed + 1);
        $fatal(1, "watchdog");
      end
    end
  end

  // ==========================================================================
  // Sequence helpers
  // ==========================================================================
  task automatic wait_cycles(input int n);
    repeat (n) @(posedge clk);
  endtask

  // Inputs that the model reads directly change only after the driver has
  // run, so the model and the design see the same value in every cycle.
  task automatic sync();
    @(posedge clk);
    #2;
  endtask

  function automatic int new_id();
    next_id++;
    return next_id - 1;
  endfunction

  task automatic write_reg(input int addr, input bit [31:0] data, input bit [3:0] strb = 4'hF,
                           input int aw_delay = -1, input int w_delay = -1);
    int id = new_id();
    wq.push_back('{id: id, addr: addr, data: data, strb: strb, aw_delay: aw_delay,
                 w_delay: w_delay});
    wait (write_done_id >= id);
  endtask

  // The model checks the data and response of every read
  task automatic read_check(input int addr);
    int id = new_id();
    rq.push_back('{id: id, addr: addr, ar_delay: -1});
    wait (read_done_id >= id);
  endtask

  // Issue a write without waiting for its response
  function automatic int post_write(input int addr, input bit [31:0] data, input int aw_delay = -1,
                                    input int w_delay = -1);
    int id = new_id();
    wq.push_back('{id: id, addr: addr, data: data, strb: 4'hF, aw_delay: aw_delay,
                 w_delay: w_delay});
    return id;
  endfunction

  function automatic int post_read(input int addr, input int ar_delay = -1);
    int id = new_id();
    rq.push_back('{id: id, addr: addr, ar_delay: ar_delay});
    return id;
  endfunction

  task automatic do_reset(input int cycles);
    reset_cycles = cycles;
    wait_cycles(cycles + 1);
  endtask

  // ==========================================================================
  // Job set-up
  // ==========================================================================
  int good_width;
  int good_height;
  int good_out_width;
  int good_out_height;
  bit good_mesh;

  // Smallest mesh stride of an output width, in whole 256-byte units
  function automatic int mesh_stride(input int out_width);
    return (8 * (out_width / 32 + 1) + 255) / 256 * 256;
  endfunction

  // With the mesh off, OUT_SIZE and the mesh planes get values that would
  // fail every check
  task automatic write_mesh(input bit enable);
    good_mesh       = enable;
    good_out_width  = 64 * rand_range(1, good_width / 64);
    good_out_height = 2 * rand_range(1, good_height / 2);
    for (int e = 0; e < 2; e++) begin
      int base = A_PLANE + 'h10 * (IMAGE_PLANES + e);
      if (enable) begin
        write_reg(base, $urandom & 32'hFFFF_FF00);
        write_reg(base + 4, $urandom);
        write_reg(base + 8, 32'(mesh_stride(good_out_width) + 256 * rand_range(0, 4)));
      end else begin
        write_reg(base, $urandom | 32'h0000_0040);
        write_reg(base + 4, $urandom);
        write_reg(base + 8, 32'(rand_range(0, 7)));
      end
    end
    if (enable) write_reg(A_OUT_SIZE, {16'(good_out_height), 16'(good_out_width)});
    else write_reg(A_OUT_SIZE, {16'(good_height + 1), 16'(good_width + 32)});
    write_reg(A_MESH, 32'(enable) | ($urandom & 32'hFFFF_FFFE));
  endtask

  // A random power of two from STRIP_MIN to 2048 whose strips reach
  // STRIP_PIX_MIN pixels at this width, or 0 if there is none
  function automatic int good_strip_rows(input int width);
    int choices[$];
    for (int rows = STRIP_MIN_ROWS; rows <= STRIP_ROWS_TOP; rows *= 2) begin
      if (rows * width >= STRIP_PIXELS) choices.push_back(rows);
    end
    return (choices.size() == 0) ? 0 : choices[rand_range(0, choices.size()-1)];
  endfunction

  // With strips off, STRIP_ROWS and the pose bases get values that would fail
  // every strip check
  task automatic write_strips(input bit enable);
    int rows = good_strip_rows(good_width);
    if (enable && rows != 0) begin
      write_reg(A_STRIP, 32'(rows) << 16 | 32'h1 | ($urandom & 32'hFFFE));
      for (int r = 0; r < 2; r++) begin
        write_reg(A_POSE + 8 * r, $urandom & 32'hFFFF_FF00);
        write_reg(A_POSE + 8 * r + 4, $urandom);
      end
    end else begin
      write_reg(A_STRIP, 32'(STRIP_MIN_ROWS - 1) << 16 | ($urandom & 32'hFFFE));
      for (int r = 0; r < 2; r++) begin
        write_reg(A_POSE + 8 * r, $urandom | 32'h0000_0020);
        write_reg(A_POSE + 8 * r + 4, $urandom);
      end
    end
  endtask

  task automatic write_good_job(input int mesh = -1, input int strip = -1);
    good_width  = 64 * rand_range(1, MAX_WIDTH / 64);
    good_height = 2 * rand_range(1, MAX_HEIGHT / 2);
    for (int c = 0; c < 4; c++) begin
      int base = A_CAM + 'h40 * c;
      write_reg(base, 32'(rand_range(64, 8191)) << 16 | 32'($urandom_range(65535)));
      write_reg(base + 4, 32'(rand_range(64, 8191)) << 16);
      write_reg(base + 8, $urandom);
      write_reg(base + 12, $urandom);
      for (int k = 0; k < 9; k++) write_reg(base + 'h10 + 4 * k, $urandom);
      for (int k = 0; k < 3; k++) write_reg(base + 'h34 + 4 * k, $urandom);
    end
    write_reg(A_NEAR, 32'(rand_range(64, 1000)) << 16);
    write_reg(A_FAR, 32'(rand_range(1001, 65535)) << 16);
    write_reg(A_SIZE, {16'(good_height), 16'(good_width)});
    write_reg(A_BLEND, $urandom);
    write_reg(A_BG, $urandom);
    write_reg(A_HOLE, 32'(rand_range(1, 4)) << 4 | 32'($urandom_range(3)));
    write_reg(A_ISP_FRAME, $urandom);
    for (int p = 0; p < IMAGE_PLANES; p++) begin
      write_reg(A_PLANE + 'h10 * p, $urandom & 32'hFFFF_FF00);
      write_reg(A_PLANE + 'h10 * p + 4, $urandom);
      write_reg(A_PLANE + 'h10 * p + 8, 32'(2 * good_width + 256 * rand_range(0, 8
                ) + 255) & 32'hFFFF_FF00);
    end
    write_mesh((mesh < 0) ? chance(50) : mesh != 0);
    write_strips((strip < 0) ? chance(50) : strip != 0);
    check(model_job_ok(), "model accepts the good job");
  endtask

  task automatic push();
    write_reg(A_CTRL, 32'h1);
  endtask

  // ==========================================================================
  // Tests
  // ==========================================================================
  int mapped[$];

  task automatic build_map();
    mapped.delete();
    for (int a = 0; a < 4096; a += 4) begin
      if (reg_kind(a) != K_NONE) mapped.push_back(a);
    end
  endtask

  task automatic test_reset_values();
    foreach (mapped[i]) read_check(mapped[i]);
    for (int i = 0; i < 40; i++) read_check(rand_range(0, 1023) * 4);
  endtask

  task automatic test_access_types();
    // All ones, then all zeros, then random partial strobes everywhere
    foreach (mapped[i]) if (mapped[i] != A_CTRL) write_reg(mapped[i], 32'hFFFF_FFFF);
    foreach (mapped[i]) read_check(mapped[i]);
    foreach (mapped[i]) if (mapped[i] != A_CTRL) write_reg(mapped[i], 32'h0);
    foreach (mapped[i]) read_check(mapped[i]);
    for (int i = 0; i < 300; i++) begin
      int a = mapped[rand_range(0, mapped.size()-1)];
      if (a == A_CTRL) continue;
      write_reg(a, $urandom, 4'($urandom));
      read_check(a);
    end
    // Unmapped and unaligned addresses
    for (int i = 0; i < 60; i++) begin
      int a = rand_range(0, 4095);
      if (a == A_CTRL) continue;
      if ((a & 'hFFC) == A_CTRL) continue;
      write_reg(a, $urandom, 4'($urandom));
      read_check(a);
    end
  endtask

  task automatic test_push_checks();
    int p;
    int c;

    write_good_job();
    wait_cycles(3);
    push();
    read_check(A_STATUS);
    read_check(A_JOB_SEQ);

    // One failing check at a time on a fresh valid job
    for (int t = 0; t < 24; t++) begin
      write_good_job();
      p = rand_range(0, IMAGE_PLANES - 1);
      c = rand_range(0, 3);
      unique case (t)
        0: write_reg(A_SIZE, {16'(good_height), 16'(good_width + 32)});
        1: write_reg(A_SIZE, {16'(good_height), 16'h0});
        2: write_reg(A_SIZE, {16'(good_height), 16'(MAX_WIDTH + 64)});
        3: write_reg(A_SIZE, {16'(good_height | 1), 16'(good_width)});
        4: write_reg(A_SIZE, {16'h0, 16'(good_width)});
        5: write_reg(A_SIZE, {16'(MAX_HEIGHT + 2), 16'(good_width)});
        6: write_reg(A_PLANE + 'h10 * p, 32'h0000_0080);
        7: write_reg(A_PLANE + 'h10 * p + 8, 32'(2 * good_width + 256 + 4));
        8:
        write_reg(A_PLANE + 'h10 * p + 8, (good_width >= 128) ? 32'(2 * good_width - 256) : 32'h0);
        9: write_reg(A_NEAR, 32'h0);
        10: write_reg(A_NEAR, stage_word(A_FAR));
        11: write_reg(A_NEAR, stage_word(A_FAR) + 1);
        12: write_reg(A_HOLE, 32'h00);
        13: write_reg(A_HOLE, 32'h50);
        14: write_reg(A_CAM + 'h40 * c, (32'd64 << 16) - 1);
        15: write_reg(A_CAM + 'h40 * c, (32'd8192 << 16) + 1);
        16: write_reg(A_CAM + 'h40 * c + 4, (32'd64 << 16) - 1);
        17: write_reg(A_CAM + 'h40 * c + 4, (32'd8192 << 16) + 1);
        // Boundary values that must be accepted
        18: begin
          write_reg(A_SIZE, {16'h2, 16'h40});
          write_reg(A_OUT_SIZE, {16'h2, 16'h40});
        end
        19: begin
          write_reg(A_SIZE, {16'(MAX_HEIGHT), 16'(MAX_WIDTH)});
          for (int q = 0; q < 10; q++) write_reg(A_PLANE + 'h10 * q + 8, 32'(2 * MAX_WIDTH));
        end
        20: write_reg(A_PLANE + 'h10 * p + 8, 32'(2 * good_width));
        21: begin
          write_reg(A_CAM + 'h40 * c, 32'd64 << 16);
          write_reg(A_CAM + 'h40 * c + 4, 32'd8192 << 16);
        end
        22: write_reg(A_HOLE, 32'h13);
        default: write_reg(A_HOLE, 32'h43);
      endcase
      push();
      read_check(A_ERR_FLAGS);
      read_check(A_CNT + 4 * C_REF);
      read_check(A_JOB_SEQ);
      write_reg(A_ERR_FLAGS, ERR_ALL);
      drain_queue();
    end
  endtask

  task automatic drain_queue();
    while (m_queue.size() != 0) begin
      inject_next.take = 1'b1;
      wait_cycles(2);
    end
  endtask

  // ==========================================================================
  // Output grid
  // ==========================================================================
  // Push the staged job and compare the outcome with the one the test
  // expects, besides the model's check of every register read. An accepted
  // job is then offered to the generator.
  task automatic push_outcome(input bit accept, input string what);
    bit [15:0] seq_before = m_seq;
    check(model_job_ok() == accept, $sformatf("model outcome of %s", what));
    drain_queue();
    push();
    read_check(A_ERR_FLAGS);
    read_check(A_CNT + 4 * C_REF);
    read_check(A_JOB_SEQ);
    check((m_seq != seq_before) == accept, $sformatf("push of %s", what));
    if (accept) wait_cycles(JOB_LOAD + 2);
  endtask

  // The offered job carries the output size of the job
  task automatic push_expect(input bit accept, input string what);
    push_outcome(accept, what);
    if (accept) begin
      check(
          job_valid && job.mesh_en == good_mesh &&
              int'(job.out_width) == (good_mesh ? good_out_width : good_width) &&
              int'(job.out_height) == (good_mesh ? good_out_height : good_height),
          $sformatf("output size offered for %s", what));
    end
    write_reg(A_ERR_FLAGS, ERR_ALL);
    drain_queue();
  endtask

  task automatic set_out_size(input int out_width, input int out_height);
    good_out_width  = out_width;
    good_out_height = out_height;
    write_reg(A_OUT_SIZE, {16'(out_height), 16'(out_width)});
  endtask

  task automatic test_mesh_checks();
    int eye;
    int base;
    int wide;

    for (int round = 0; round < 4; round++) begin
      eye  = rand_range(0, 1);
      base = A_PLANE + 'h10 * (IMAGE_PLANES + eye);

      // Mesh off: garbage in OUT_SIZE and the mesh planes is ignored
      write_good_job(0);
      cov_mesh_garbage++;
      push_expect(1'b1, "mesh off with a bad output size");
      write_reg(A_OUT_SIZE, 32'h0);
      write_reg(base + 8, 32'h0);
      push_expect(1'b1, "mesh off with a zero output size and stride");

      // The same staging with the mesh switched on is refused
      write_reg(A_MESH, 32'h1);
      good_mesh = 1'b1;
      push_expect(1'b0, "mesh on with a zero output size");
      write_reg(A_MESH, 32'h0);
      good_mesh = 1'b0;
      push_expect(1'b1, "mesh off again");

      // Mesh on, good, then one failing check at a time
      write_good_job(1);
      push_expect(1'b1, "mesh on");
      set_out_size(64, 2);
      push_expect(1'b1, "smallest output size");
      for (int e = 0; e < 2; e++) begin
        write_reg(A_PLANE + 'h10 * (IMAGE_PLANES + e) + 8, 32'(mesh_stride(good_width)));
      end
      push_expect(1'b1, "smallest mesh strides");
      set_out_size(good_width, good_height);
      push_expect(1'b1, "output size equal to the frame");

      set_out_size(good_width + 64, good_height);
      push_expect(1'b0, "output wider than the frame");
      set_out_size(good_width, good_height + 2);
      push_expect(1'b0, "output taller than the frame");
      set_out_size(good_width - 32, good_height);
      push_expect(1'b0, "output width not a multiple of 64");
      set_out_size(0, good_height);
      push_expect(1'b0, "zero output width");
      set_out_size(good_width, good_height - 1);
      push_expect(1'b0, "odd output height");
      set_out_size(good_width, 0);
      push_expect(1'b0, "zero output height");
      set_out_size(good_width, good_height);

      write_reg(base, $urandom | 32'h0000_0080);
      push_expect(1'b0, "misaligned mesh base");
      write_reg(base, $urandom & 32'hFFFF_FF00);
      write_reg(base + 8, 32'(mesh_stride(good_width) + 128));
      push_expect(1'b0, "misaligned mesh stride");
      write_reg(base + 8, 32'h0);
      push_expect(1'b0, "zero mesh stride");
      write_reg(base + 8, 32'(mesh_stride(good_width)));
      push_expect(1'b1, "mesh planes restored");

      // The knot row outgrows one 256-byte unit past 992 output columns
      if (good_width >= 1024) wide = good_width;
      else wide = 0;
      if (wide != 0) begin
        set_out_size(wide, good_height);
        write_reg(base + 8, 32'(256 * ((8 * (wide / 32 + 1)) / 256)));
        push_expect(1'b0, "mesh stride one unit short of the knot row");
      end
    end

    // At the largest width the knot row takes 8 * 65 bytes
    if (MAX_WIDTH >= 2048) begin
      write_good_job(1);
      write_reg(A_SIZE, {16'(good_height), 16'(2048)});
      good_width = 2048;
      for (int p = 0; p < IMAGE_PLANES; p++) write_reg(A_PLANE + 'h10 * p + 8, 32'h1000);
      set_out_size(1984, good_height);
      write_reg(A_PLANE + 'h10 * IMAGE_PLANES + 8, 32'h200);
      write_reg(A_PLANE + 'h10 * (IMAGE_PLANES + 1) + 8, 32'h200);
      push_expect(1'b1, "stride of 512 for 63 knots");
      set_out_size(2048, good_height);
      push_expect(1'b0, "stride of 512 for 65 knots");
      write_reg(A_PLANE + 'h10 * (IMAGE_PLANES + 1) + 8, 32'h300);
      push_expect(1'b0, "stride of 512 for 65 knots on eye 0 only");
      write_reg(A_PLANE + 'h10 * IMAGE_PLANES + 8, 32'h300);
      push_expect(1'b1, "stride of 768 for 65 knots");
    end
  endtask

  // MESH acts on byte 0 only, and ERR_FLAGS.MESH clears under WSTRB[1]
  task automatic test_mesh_strobes();
    write_reg(A_MESH, 32'h0);
    write_reg(A_MESH, 32'hFFFF_FFFF, 4'b1110);
    read_check(A_MESH);
    check(!stage_word(A_MESH) [0], "MESH ignores a write without byte 0");
    write_reg(A_MESH, 32'h1, 4'b0001);
    read_check(A_MESH);
    write_reg(A_OUT_SIZE, 32'h1234_5678, 4'b0110);
    read_check(A_OUT_SIZE);
    write_reg(A_MESH, 32'h0);

    write_reg(A_ERR_FLAGS, ERR_ALL);
    inject_next.mesh_flag = 2'b01;
    wait_cycles(2);
    read_check(A_ERR_FLAGS);
    write_reg(A_ERR_FLAGS, ERR_ALL, 4'b1101);
    read_check(A_ERR_FLAGS);
    check(m_err[8], "ERR_FLAGS.MESH kept without WSTRB[1]");
    write_reg(A_ERR_FLAGS, 32'h100, 4'b0010);
    read_check(A_ERR_FLAGS);
    check(!m_err[8], "ERR_FLAGS.MESH cleared by WSTRB[1]");
    write_reg(A_IRQ_STATUS, 32'hF);
  endtask

  // Mesh flag events raise ERROR, pace events are status only
  task automatic test_mesh_flags();
    write_reg(A_ERR_FLAGS, ERR_ALL);
    write_reg(A_MESH_STATUS, 32'h3);
    write_reg(A_IRQ_STATUS, 32'hF);
    write_reg(A_IRQ_ENABLE, 32'h4);
    read_check(A_IRQ_STATUS);

    // Pace of eye 1, then of eye 0 in the cycle eye 1 is cleared
    inject_next.mesh_pace = 2'b10;
    wait_cycles(2);
    read_check(A_MESH_STATUS);
    read_check(A_IRQ_STATUS);
    check(!irq && m_pace == 2'b10, "pace sets its eye and no interrupt");
    write_reg(A_MESH_STATUS, 32'h1);
    read_check(A_MESH_STATUS);
    inject_commit.mesh_pace = 2'b01;
    write_reg(A_MESH_STATUS, 32'h2);
    read_check(A_MESH_STATUS);
    write_reg(A_MESH_STATUS, 32'h3, 4'b1110);
    read_check(A_MESH_STATUS);
    check(m_pace == 2'b01, "pace of eye 0 sticky");

    // Clear in the cycle of a new pace event of the same eye
    inject_commit.mesh_pace = 2'b01;
    write_reg(A_MESH_STATUS, 32'h3);
    read_check(A_MESH_STATUS);
    write_reg(A_MESH_STATUS, 32'h3);
    read_check(A_MESH_STATUS);

    // Mesh flag of both eyes in one cycle with a pace event
    inject_next.mesh_flag = 2'b11;
    inject_next.mesh_pace = 2'b01;
    wait_cycles(2);
    read_check(A_ERR_FLAGS);
    read_check(A_IRQ_STATUS);
    read_check(A_MESH_STATUS);
    check(irq && m_err == 9'h100, "mesh flag raises ERROR");

    // ERROR stays while ERR_FLAGS.MESH is set
    write_reg(A_IRQ_STATUS, 32'h4);
    read_check(A_IRQ_STATUS);
    write_reg(A_ERR_FLAGS, 32'h100);
    write_reg(A_IRQ_STATUS, 32'h4);
    read_check(A_IRQ_STATUS);
    check(!irq, "ERROR cleared after ERR_FLAGS.MESH");
    write_reg(A_MESH_STATUS, 32'h3);
    write_reg(A_IRQ_ENABLE, 32'h0);
  endtask

  // ==========================================================================
  // Strips
  // ==========================================================================
  // STRIP acts on ENABLE with WSTRB[0] and on STRIP_ROWS byte by byte, and
  // POSEr_HI only with WSTRB[0]
  task automatic test_strip_strobes();
    read_check(A_BUILD_STRIP);
    write_reg(A_STRIP, 32'h0);
    write_reg(A_STRIP, 32'hFFFF_FFFF, 4'b1110);
    read_check(A_STRIP);
    check(stage_word(A_STRIP) == 32'hFFFF_0000, "STRIP keeps ENABLE without WSTRB[0]");
    write_reg(A_STRIP, 32'h1234_5601, 4'b0001);
    read_check(A_STRIP);
    write_reg(A_STRIP, 32'h0080_0000, 4'b0100);
    read_check(A_STRIP);
    check(stage_word(A_STRIP) == 32'hFF80_0001, "STRIP_ROWS written by byte");
    write_reg(A_STRIP, 32'h0100_0000, 4'b1000);
    read_check(A_STRIP);
    for (int r = 0; r < 2; r++) begin
      write_reg(A_POSE + 8 * r, 32'h0);
      write_reg(A_POSE + 8 * r + 4, 32'h0);
      write_reg(A_POSE + 8 * r, 32'hA5C3_E1F0, 4'b0101);
      read_check(A_POSE + 8 * r);
      write_reg(A_POSE + 8 * r + 4, 32'hFFFF_FF7E, 4'b1110);
      read_check(A_POSE + 8 * r + 4);
      check(stage_word(A_POSE + 8 * r + 4) == 0, $sformatf("POSE%0d_HI ignores bytes 1 to 3", r));
      write_reg(A_POSE + 8 * r + 4, 32'hFFFF_FF7E, 4'b0001);
      read_check(A_POSE + 8 * r + 4);
    end
    for (int r = 0; r < 2; r++) read_check(A_POSE + 8 * r + 4);
    write_reg(A_STRIP, 32'h0);
  endtask

  int cov_strip_accept, cov_strip_refuse, cov_strip_ignored, cov_strip_pixels;

  // Push the staged job with the outcome the test expects, and compare the
  // strip fields offered to the generator with the rules of the interface
  task automatic push_expect_strip(input bit accept, input string what);
    bit enable = stage_word(A_STRIP) [0];
    int rows = int'(stage_word(A_STRIP) [31:16]);
    int log2 = strip_log2_of(enable, rows);
    int strips = strip_count(enable, rows, int'(stage_word(A_SIZE) [31:16]));
    bit fields_ok;

    if (enable && accept) cov_strip_accept++;
    if (enable && !accept) cov_strip_refuse++;
    if (!enable && !strip_ok(rows, int'(stage_word(A_SIZE) [15:0]))) cov_strip_ignored++;
    write_reg(A_ERR_FLAGS, ERR_ALL);
    push_outcome(accept, what);
    check(m_err[3] == !accept, $sformatf("PUSH_BAD after %s", what));
    if (accept) begin
      fields_ok = job_valid && job.strip_en == enable && int'(job.strip_log2) == log2 &&
          int'(job.strips) == strips;
      for (int r = 0; r < 2; r++) fields_ok &= (job.pose_addr[r] == pose_base(r));
      check(fields_ok, $sformatf(
            "strip fields offered for %s: log2 %0d strips %0d", what, job.strip_log2, job.strips));
    end
    write_reg(A_ERR_FLAGS, ERR_ALL);
    drain_queue();
  endtask

  task automatic set_strip(input bit enable, input int rows);
    write_reg(A_STRIP, 32'(rows) << 16 | 32'(enable));
  endtask

  task automatic set_size(input int width, input int height);
    good_width  = width;
    good_height = height;
    write_reg(A_SIZE, {16'(height), 16'(width)});
    for (int p = 0; p < IMAGE_PLANES; p++) write_reg(A_PLANE + 'h10 * p + 8, 32'(4 * MAX_WIDTH));
  endtask

  // Smallest legal width whose strips of the given rows hold enough pixels
  function automatic int strip_width(input int rows);
    int width = 64;
    while (width * rows < STRIP_PIXELS) width += 64;
    return width;
  endfunction

  // Each boundary with strips on, then the same staging with strips off
  task automatic strip_case(input int rows, input int width, input bit accept, input string what);
    set_size(width, good_height);
    for (int enable = 1; enable >= 0; enable--) begin
      set_strip(enable[0], rows);
      push_expect_strip(enable == 0 || accept, $sformatf(
                        "%s, strips %s", what, (enable != 0) ? "on" : "off"));
    end
  endtask

  task automatic test_strip_checks();
    int min_width = strip_width(STRIP_MIN_ROWS);
    int short_width;

    write_good_job(0, 1);
    set_size(good_width, 2 * rand_range(1, MAX_HEIGHT / 2));

    // STRIP_ROWS range and form
    strip_case(STRIP_MIN_ROWS, min_width, 1'b1, "STRIP_ROWS at STRIP_MIN");
    strip_case(STRIP_MIN_ROWS / 2, MAX_WIDTH, 1'b0, "STRIP_ROWS at STRIP_MIN/2");
    strip_case(STRIP_ROWS_TOP, 64, 1'b1, "STRIP_ROWS at 2048");
    strip_case(2 * STRIP_ROWS_TOP, 64, 1'b0, "STRIP_ROWS at 4096");
    strip_case(STRIP_MIN_ROWS + STRIP_MIN_ROWS / 2, MAX_WIDTH, 1'b0, "STRIP_ROWS of two bits");
    strip_case(STRIP_MIN_ROWS + 1, MAX_WIDTH, 1'b0, "STRIP_ROWS one above STRIP_MIN");
    strip_case(0, MAX_WIDTH, 1'b0, "zero STRIP_ROWS");
    strip_case('hFFFF, MAX_WIDTH, 1'b0, "STRIP_ROWS of all ones");
    strip_case(1 << 15, MAX_WIDTH, 1'b0, "STRIP_ROWS at 32768");

    // Strip pixels at the boundary, where a legal width reaches it
    for (int rows = STRIP_MIN_ROWS; rows <= STRIP_ROWS_TOP; rows *= 2) begin
      if (STRIP_PIXELS % rows == 0 && (STRIP_PIXELS / rows) % 64 == 0) begin
        strip_case(rows, STRIP_PIXELS / rows, 1'b1, $sformatf("%0d rows of 4096 pixels", rows));
        cov_strip_pixels++;
      end
      short_width = STRIP_PIXELS / 2 / rows;
      if (STRIP_PIXELS / 2 % rows == 0 && short_width % 64 == 0 && short_width >= 64) begin
        strip_case(rows, short_width, 1'b0, $sformatf("%0d rows of 2048 pixels", rows));
        cov_strip_pixels++;
      end
    end

    // Pose table bases
    set_size(min_width, good_height);
    write_reg(A_POSE, 32'h0000_0080);
    strip_case(STRIP_MIN_ROWS, min_width, 1'b0, "POSE0 base at 128 bytes");
    write_reg(A_POSE, 32'hFFFF_FF00);
    write_reg(A_POSE + 8, 32'h0000_0101);
    strip_case(STRIP_MIN_ROWS, min_width, 1'b0, "POSE1 base at 257 bytes");
    write_reg(A_POSE + 8, 32'h8000_0000);
    write_reg(A_POSE + 4, 32'hFFFF_FFFF);
    write_reg(A_POSE + 12, 32'h0000_0080);
    strip_case(STRIP_MIN_ROWS, min_width, 1'b1, "pose bases in the upper bytes");

    // Strip counts
    for (int rows = STRIP_MIN_ROWS; rows <= STRIP_ROWS_TOP; rows *= 2) begin
      int width = strip_width(rows);
      set_size(width, MAX_HEIGHT);
      set_strip(1'b1, rows);
      push_expect_strip(1'b1, $sformatf("%0d rows at full height", rows));
      if (rows + rows / 2 <= MAX_HEIGHT) begin
        set_size(width, rows + rows / 2 + 2 * rand_range(0, rows / 4 - 1));
        push_expect_strip(1'b1, $sformatf("%0d rows and a long last strip", rows));
      end
      set_size(width, rows - 2);
      push_expect_strip(1'b1, $sformatf("%0d rows on a shorter frame", rows));
      set_size(width, 2);
      push_expect_strip(1'b1, $sformatf("%0d rows on a frame of two rows", rows));
    end
    set_strip(1'b0, 0);
  endtask

  // A queued job keeps its strip fields when the staging set changes
  task automatic test_strip_shadow();
    drain_queue();
    take_enable = 1'b0;
    for (int j = 0; j < 4; j++) begin
      write_good_job(-1, j % 2);
      push();
      write_reg(A_STRIP, $urandom);
      write_reg(A_POSE + 8 * (j % 2), $urandom);
    end
    read_check(A_STATUS);
    while (m_queue.size() != 0) begin
      wait_cycles(JOB_LOAD + 1);
      check(
          job_valid && job.strip_en == m_queue[0].strip_en && job.pose_addr == m_queue[0].pose_addr,
          "shadowed strip fields");
      inject_next.take = 1'b1;
      wait_cycles(2);
    end
    take_enable = 1'b1;
  endtask

  // Mesh events up to four a cycle, then a clear
  task automatic test_mesh_counter();
    write_reg(A_CTRL, 32'h2);
    for (int n = 0; n <= 4; n++) begin
      inject_next.mesh_drop      = 4'((1 << n) - 1) << (4 - n);
      inject_next.mesh_drop_bank = 4'($urandom);
      wait_cycles(2);
      read_check(A_CNT + 4 * C_MESH);
    end
    check(m_count[C_MESH] == 32'd10, "CNT_MESH counts 0 to 4 events a cycle");
    inject_sample.mesh_drop = 4'hF;
    read_check(A_CNT + 4 * C_MESH);
    read_check(A_CNT + 4 * C_MESH);
    write_reg(A_CTRL, 32'h2);
    read_check(A_CNT + 4 * C_MESH);
    check(m_count[C_MESH] == 0, "CNT_MESH cleared");
  endtask

  // Mesh and pace frame flags go to the completion of their own bank
  task automatic test_mesh_done();
    clear_bank_flags();
    pop_all_done();
    write_reg(A_ERR_FLAGS, ERR_ALL);
    for (int f = 0; f < 4; f++) begin
      bit frame_bank = done_seq_next[0];
      inject_next.mesh_flag      = 2'(f + 1);
      inject_next.mesh_flag_bank = {2{frame_bank ^ f[0]}};
      inject_next.mesh_pace      = 2'(f + 2);
      inject_next.mesh_pace_bank = {2{frame_bank ^ f[1]}};
      wait_cycles(2);
      inject_next.done = 1'b1;
      wait_cycles(2);
      read_check(A_DONE_INFO);
      write_reg(A_CTRL, 32'h4);
      read_check(A_DONE_INFO);
    end
    // Events of the completion cycle are reported with it
    inject_next.done           = 1'b1;
    inject_next.mesh_flag      = 2'b10;
    inject_next.mesh_flag_bank = {2{done_seq_next[0]}};
    inject_next.mesh_pace      = 2'b01;
    inject_next.mesh_pace_bank = {2{done_seq_next[0]}};
    wait_cycles(2);
    read_check(A_DONE_INFO);
    check(m_done.size() != 0 && m_done[0][23:22] == 2'b11, "frame flags of the completion cycle");
    pop_all_done();
    write_reg(A_ERR_FLAGS, ERR_ALL);
    write_reg(A_MESH_STATUS, 32'h3);
    write_reg(A_IRQ_STATUS, 32'hF);
  endtask


  task automatic test_queue_full();
    drain_queue();
    write_good_job();
    for (int i = 0; i < 5; i++) begin
      push();
      read_check(A_STATUS);
    end
    read_check(A_ERR_FLAGS);
    read_check(A_CNT + 4 * C_REF);

    // Push to a full queue meets a take: refused
    inject_commit.take = 1'b1;
    push();
    read_check(A_STATUS);
    read_check(A_IRQ_STATUS);

    // Three queued and a take at the push: accepted
    inject_commit.take = 1'b1;
    push();
    read_check(A_STATUS);
    read_check(A_JOB_SEQ);
    write_reg(A_IRQ_STATUS, 32'hF);
    drain_queue();
    read_check(A_STATUS);
  endtask

  task automatic test_w1c_collisions();
    // Set both causes, then clear each in the cycle the cause repeats
    inject_next.done   = 1'b1;
    inject_next.rd_err = 1'b1;
    wait_cycles(2);
    read_check(A_IRQ_STATUS);
    inject_commit.done = 1'b1;
    write_reg(A_IRQ_STATUS, 32'h1);
    read_check(A_IRQ_STATUS);
    inject_commit.rd_err = 1'b1;
    write_reg(A_ERR_FLAGS, 32'h1);
    read_check(A_ERR_FLAGS);
    write_reg(A_ERR_FLAGS, ERR_ALL);
    write_reg(A_IRQ_STATUS, 32'hF);
    read_check(A_IRQ_STATUS);
    read_check(A_ERR_FLAGS);
  endtask

  task automatic test_counters();
    // Read in the cycle of an increment returns the old value
    for (int i = 0; i < COUNTERS; i++) begin
      inject_sample.band_drop = 4'($urandom);
      inject_sample.win_drop  = 4'($urandom);
      inject_sample.mesh_drop = 4'($urandom);
      inject_sample.rd_err    = 1'b1;
      inject_sample.wr_err    = 1'b1;
      inject_sample.done      = 1'b1;
      read_check(A_CNT + 4 * i);
      read_check(A_CNT + 4 * i);
    end
    // Clear in the cycle of an increment leaves zero
    inject_commit.band_drop = 4'hF;
    inject_commit.win_drop  = 4'h3;
    inject_commit.mesh_drop = 4'h7;
    inject_commit.rd_err    = 1'b1;
    inject_commit.done      = 1'b1;
    write_reg(A_CTRL, 32'h2);
    for (int i = 0; i < COUNTERS; i++) read_check(A_CNT + 4 * i);
  endtask

  // Two takes clear the frame flags of both banks
  task automatic clear_bank_flags();
    drain_queue();
    write_good_job();
    push();
    push();
    drain_queue();
  endtask

  task automatic pop_all_done();
    while (m_done.size() != 0) begin
      read_check(A_DONE_INFO);
      write_reg(A_CTRL, 32'h4);
    end
  endtask

  task automatic test_isp();
    clear_bank_flags();
    pop_all_done();

    // Row pulses before the first frame start are ignored
    for (int i = 0; i < 5; i++) begin
      inject_next.row_done = 2'b11;
      wait_cycles(2);
    end
    read_check(A_ISP0);
    read_check(A_ISP1);
    inject_next.frame_start = 2'b01;
    wait_cycles(2);
    for (int i = 0; i < 7; i++) begin
      inject_next.row_done = 2'b11;
      wait_cycles(2);
    end
    read_check(A_ISP0);
    read_check(A_ISP1);

    // Bank 0 expects frame 0 of reference 0 with 8 rows, bank 1 is not valid
    sync();
    bank[0].valid            = 1'b1;
    bank[0].job.isp_frame[0] = 16'h0;
    bank[0].job.isp_frame[1] = 16'h0;
    bank[0].job.height       = 16'd8;
    bank[1].valid            = 1'b0;
    bank[1].job.isp_frame[0] = 16'h0;
    bank[1].job.height       = 16'd100;
    inject_next.frame_start  = 2'b11;
    wait_cycles(2);
    read_check(A_ERR_FLAGS);
    read_check(A_ISP0);
    read_check(A_ISP1);
    clear_bank_flags();

    // Frame 1 of reference 0 ends with 8 rows, the last one in the cycle of
    // the next frame start. Bank 1 expects 8 rows and bank 0 expects 9.
    sync();
    bank[0].job.isp_frame[0] = 16'h1;
    bank[0].job.height       = 16'd9;
    bank[1].valid            = 1'b1;
    bank[1].job.isp_frame[0] = 16'h1;
    bank[1].job.isp_frame[1] = 16'h7;
    bank[1].job.height       = 16'd8;
    write_reg(A_ERR_FLAGS, ERR_ALL);
    for (int i = 0; i < 7; i++) begin
      inject_next.row_done = 2'b01;
      wait_cycles(2);
    end
    inject_next.row_done    = 2'b01;
    inject_next.frame_start = 2'b01;
    wait_cycles(2);
    read_check(A_ERR_FLAGS);
    read_check(A_ISP0);
    read_check(A_STATUS);
    inject_next.done = 1'b1;
    wait_cycles(2);
    inject_next.done = 1'b1;
    wait_cycles(2);
    pop_all_done();
    sync();
    bank[0] = '0;
    bank[1] = '0;
  endtask

  task automatic test_done_fifo();
    write_reg(A_CTRL, 32'h4);
    while (m_done.size() != 0) write_reg(A_CTRL, 32'h4);
    // Pop on an empty FIFO
    write_reg(A_CTRL, 32'h4);
    read_check(A_DONE_INFO);
    read_check(A_STATUS);
    // Flags tagged per bank, then six completions for four places
    inject_next.rd_err    = 1'b1;
    inject_next.rd_bank   = done_seq_next[0];
    inject_next.pose      = 1'b1;
    inject_next.pose_bank = !done_seq_next[0];
    wait_cycles(2);
    for (int i = 0; i < 6; i++) begin
      inject_next.done      = 1'b1;
      inject_next.band_drop = 4'(1 << i % 4);
      inject_next.band_bank = 4'($urandom);
      wait_cycles(2);
      read_check(A_DONE_INFO);
    end
    // A completion that meets a pop on a full FIFO is kept
    inject_commit.done = 1'b1;
    write_reg(A_CTRL, 32'h4);
    for (int i = 0; i < 5; i++) begin
      read_check(A_DONE_INFO);
      write_reg(A_CTRL, 32'h4);
    end
    read_check(A_DONE_INFO);
    read_check(A_CNT + 4 * C_FRAMES);
  endtask

  // A take clears the flags of its own bank only
  task automatic test_take_clears_flags();
    clear_bank_flags();
    pop_all_done();
    push();
    inject_next.wr_err   = 1'b1;
    inject_next.wr_bank  = m_seq[0];
    inject_next.win_drop = 4'b0101;
    inject_next.win_bank = {2{1'b0, !m_seq[0]}};
    wait_cycles(2);
    drain_queue();
    inject_next.done = 1'b1;
    wait_cycles(2);
    inject_next.done = 1'b1;
    wait_cycles(2);
    pop_all_done();
  endtask

  // The register header against the package offsets and the model map
  import "DPI-C" function int fdb_regs_offset(input int index);
  import "DPI-C" function int fdb_regs_cam(
    input int cam,
    input int word
  );
  import "DPI-C" function int fdb_regs_plane(
    input int plane,
    input int word
  );

  task automatic test_header();
    logic [CSR_ADDR_BITS-1:0] expected[$] = '{
        CSR_ID,
        CSR_BUILD,
        CSR_CTRL,
        CSR_STATUS,
        CSR_IRQ_STATUS,
        CSR_IRQ_ENABLE,
        CSR_ERR_FLAGS,
        CSR_JOB_SEQ,
        CSR_CNT_BAND,
        CSR_CNT_WIN,
        CSR_CNT_RD_ERR,
        CSR_CNT_WR_ERR,
        CSR_CNT_REFUSED,
        CSR_CNT_FRAMES,
        CSR_CNT_MESH,
        CSR_MESH_STATUS,
        CSR_DONE_INFO,
        CSR_EYE0_ROWS,
        CSR_EYE1_ROWS,
        CSR_ISP0,
        CSR_ISP1,
        CSR_BUILD_MESH,
        CSR_BUILD_STRIP,
        CSR_NEAR,
        CSR_FAR,
        CSR_SIZE,
        CSR_BLEND_THR,
        CSR_BG_THR,
        CSR_HOLE,
        CSR_ISP_FRAME,
        CSR_OUT_SIZE,
        CSR_MESH,
        CSR_STRIP,
        CSR_POSE_BASE,
        CSR_POSE_BASE + 12'h4,
        CSR_POSE_BASE + 12'(POSE_STRIDE),
        CSR_POSE_BASE + 12'(POSE_STRIDE + 4)
    };
    foreach (expected[i]) begin
      check(fdb_regs_offset(i) == int'(expected[i]) && reg_kind(int'(expected[i])) != K_NONE,
            $sformatf("header offset %0d", i));
    end
    check(fdb_regs_offset(expected.size()) == -1, "header offset list length");
    for (int c = 0; c < 4; c++) begin
      for (int k = 0; k < 16; k++) begin
        int word = (k < 4) ? 4 * k : (k < 13) ? 'h10 + 4 * (k - 4) : 'h34 + 4 * (k - 13);
        check(fdb_regs_cam(c, k) == int'(CSR_CAM_BASE) + CAM_STRIDE * c + word, $sformatf(
              "header camera %0d word %0d", c, k));
      end
    end
    for (int p = 0; p < NUM_PLANES; p++) begin
      for (int w = 0; w < 3; w++) begin
        check(fdb_regs_plane(p, w) == int'(CSR_PLANE_BASE) + PLANE_STRIDE * p + 4 * w, $sformatf(
              "header plane %0d word %0d", p, w));
      end
    end
  endtask

  // Counters start near the top through a forced value, because 2^32 events
  // cannot be simulated. Nothing else happens in the forced cycle.
  task automatic test_saturation();
    localparam bit [31:0] NEAR_TOP = 32'hFFFF_FFFD;
    sync();
    force u_dut.count_r = {COUNTERS{NEAR_TOP}};
    for (int i = 0; i < COUNTERS; i++) m_count[i] = NEAR_TOP;
    sync();
    release u_dut.count_r;
    for (int i = 0; i < 3; i++) begin
      inject_next.band_drop = 4'hF;
      inject_next.win_drop  = 4'h1;
      inject_next.mesh_drop = (i == 0) ? 4'h5 : 4'hF;
      inject_next.rd_err    = 1'b1;
      inject_next.done      = 1'b1;
      wait_cycles(2);
      for (int c = 0; c < COUNTERS; c++) read_check(A_CNT + 4 * c);
    end
    write_reg(A_CTRL, 32'h2);
    pop_all_done();
  endtask

  task automatic test_interrupts();
    write_reg(A_IRQ_STATUS, 32'hF);
    write_reg(A_ERR_FLAGS, ERR_ALL);
    for (int e = 0; e < 16; e++) begin
      write_reg(A_IRQ_ENABLE, 32'(e));
      inject_next.done   = chance(50);
      inject_next.pose   = chance(50);
      inject_next.rd_err = chance(30);
      wait_cycles(3);
      read_check(A_IRQ_STATUS);
      write_reg(A_ERR_FLAGS, ERR_ALL);
      write_reg(A_IRQ_STATUS, 32'($urandom_range(15)));
      read_check(A_IRQ_STATUS);
    end
  endtask

  task automatic test_eye_rows();
    for (int i = 0; i < 8; i++) begin
      sync();
      eye_rows[i%2] = 16'($urandom);
      eye_seq[i%2]  = 16'($urandom);
      read_check(A_EYE0);
      read_check(A_EYE1);
    end
    sync();
    eye_rows = '0;
    eye_seq  = '1;
  endtask

  task automatic test_random_traffic(input int ops);
    traffic = 1'b1;
    write_good_job();
    for (int i = 0; i < ops; i++) begin
      int sel = rand_range(0, 99);
      if (sel < 35) read_check(mapped[rand_range(0, mapped.size()-1)]);
      else if (sel < 45) read_check(rand_range(0, 4095));
      else if (sel < 55) push();
      else if (sel < 62) write_reg(A_CTRL, 32'($urandom_range(7)) & 32'h6);
      else if (sel < 70) write_reg(A_IRQ_STATUS, $urandom);
      else if (sel < 75) write_reg(A_ERR_FLAGS, $urandom);
      else if (sel < 80) write_reg(A_IRQ_ENABLE, $urandom);
      else if (sel < 90) begin
        int a = mapped[rand_range(0, mapped.size()-1)];
        if (a != A_CTRL) write_reg(a, $urandom, 4'($urandom));
      end else begin
        // Read and write in flight together
        int wid;
        int rid;
        int a = mapped[rand_range(0, mapped.size()-1)];
        if (a == A_CTRL) a = A_IRQ_ENABLE;
        wid = post_write(a, $urandom);
        rid = post_read(a);
        wait (write_done_id >= wid && read_done_id >= rid);
      end
      if (i % 50 == 0) begin
        sync();
        bank[0].valid         = chance(50);
        bank[1].valid         = chance(50);
        bank[0].job.isp_frame = {m_frame[1] - 16'(chance(30)), m_frame[0] - 16'(chance(30))};
        bank[1].job.isp_frame = {m_frame[1], m_frame[0]};
        bank[0].job.height    = 16'(rand_range(0, 40));
        bank[1].job.height    = 16'(rand_range(0, 40));
        busy                  = chance(50);
      end
    end
    traffic = 1'b0;
    sync();
    bank[0] = '0;
    bank[1] = '0;
    busy    = 1'b0;
  endtask

  task automatic test_reset_mid_traffic();
    int id;
    int rid;
    // Address held, data withheld
    id = post_write(A_IRQ_ENABLE, 32'hF, 0, 50);
    wait_cycles(4);
    do_reset(2);
    wait (write_done_id >= id);
    read_check(A_IRQ_ENABLE);
    // Data held, address withheld
    id = post_write(A_IRQ_ENABLE, 32'hF, 50, 0);
    wait_cycles(4);
    do_reset(1);
    wait (write_done_id >= id);
    // Response pending
    ready_pct = 0;
    id        = post_write(A_IRQ_ENABLE, 32'h5, 0, 0);
    void'(post_read(A_IRQ_ENABLE, 0));
    wait_cycles(8);
    do_reset(3);
    ready_pct = 70;
    wait (write_done_id >= id);
    read_check(A_IRQ_ENABLE);
    // Traffic and queued jobs, a write in flight, then accesses in the first
    // cycle after reset
    write_good_job();
    push();
    push();
    traffic = 1'b1;
    wait_cycles(30);
    id = post_write(A_IRQ_ENABLE, 32'h3, 0, 0);
    wait_cycles(1);
    reset_cycles = 2;
    wait_cycles(1);
    traffic = 1'b0;
    rid     = post_read(A_STATUS, 0);
    id      = post_write(A_IRQ_ENABLE, 32'hA, 0, 0);
    wait (write_done_id >= id && read_done_id >= rid);
    foreach (mapped[i]) read_check(mapped[i]);
  endtask

  task automatic test_throughput();
    int start;
    int writes = 64;
    int reads = 64;
    ready_pct = 100;
    max_delay = 0;
    start     = cycle;
    for (int i = 0; i < writes; i++) write_reg(A_BLEND, $urandom);
    $display("ctrl: %0d writes in %0d cycles, %.3f per clock", writes, cycle - start,
             real'(writes) / real'(cycle - start));
    start = cycle;
    for (int i = 0; i < reads; i++) read_check(A_BLEND);
    $display("ctrl: %0d reads in %0d cycles, %.3f per clock", reads, cycle - start,
             real'(reads) / real'(cycle - start));
    ready_pct = 70;
    max_delay = 3;
  endtask

  // ==========================================================================
  // Main
  // ==========================================================================
  initial begin
    int seed;
    seed = 1;
    void'($value$plusargs("seed=%d", seed));
    void'($urandom(seed));

    csr_awvalid     = 1'b0;
    csr_wvalid      = 1'b0;
    csr_arvalid     = 1'b0;
    csr_bready      = 1'b0;
    csr_rready      = 1'b0;
    csr_awaddr      = '0;
    csr_araddr      = '0;
    csr_wdata       = '0;
    csr_wstrb       = '0;
    isp_frame_start = '0;
    isp_row_done    = '0;
    job_take        = 1'b0;
    bank            = '0;
    busy            = 1'b0;
    pose_event      = 1'b0;
    pose_bank       = 1'b0;
    rd_err          = 1'b0;
    rd_err_bank     = 1'b0;
    wr_err          = 1'b0;
    wr_err_bank     = 1'b0;
    band_drop       = '0;
    band_drop_bank  = '0;
    win_drop        = '0;
    win_drop_bank   = '0;
    mesh_drop       = '0;
    mesh_drop_bank  = '0;
    mesh_flag       = '0;
    mesh_flag_bank  = '0;
    mesh_pace       = '0;
    mesh_pace_bank  = '0;
    frame_done      = 1'b0;
    frame_done_seq  = '0;
    frame_done_bank = 1'b0;
    eye_rows        = '0;
    eye_seq         = '1;

    build_map();
    test_header();
    reset_cycles = 4;
    void'(post_read(A_ID, 0));
    void'(post_write(A_IRQ_ENABLE, 32'h1, 0, 0));
    wait_cycles(10);

    test_reset_values();
    test_access_types();
    test_push_checks();
    test_mesh_checks();
    test_mesh_strobes();
    test_strip_strobes();
    test_strip_checks();
    test_strip_shadow();
    test_queue_full();
    test_w1c_collisions();
    test_counters();
    test_mesh_counter();
    test_mesh_flags();
    test_mesh_done();
    read_check(A_BUILD_MESH);
    test_isp();
    test_done_fifo();
    test_take_clears_flags();
    test_saturation();
    test_interrupts();
    test_eye_rows();
    test_throughput();
    test_random_traffic(3000);
    test_reset_mid_traffic();
    test_random_traffic(1000);
    wait_cycles(10);

    // Every collision and corner case must have happened
    check(cov_push_take_full > 0, "cover push to a full queue during a take");
    check(cov_push_take_room > 0, "cover accepted push during a take");
    check(cov_w1c_irq > 0, "cover interrupt clear with a new cause");
    check(cov_w1c_err > 0, "cover error flag clear with a new cause");
    check(cov_read_incr > 0, "cover counter read during increment");
    check(cov_clr_incr > 0, "cover counter clear during increment");
    check(cov_pop_empty > 0, "cover pop of an empty completion FIFO");
    check(cov_overflow > 0, "cover completion FIFO overflow");
    check(cov_full_pop_push > 0, "cover completion and pop on a full FIFO");
    check(cov_isp_short > 0, "cover short ISP frame");
    check(cov_row_before_start > 0, "cover row pulse before the first frame start");
    check(cov_start_with_row > 0, "cover row pulse with a frame start");
    check(cov_reset_aw > 0, "cover reset with an address held");
    check(cov_reset_w > 0, "cover reset with data held");
    check(cov_reset_b > 0, "cover reset with a response pending");
    check(cov_reset_r > 0, "cover reset with a read in flight");
    check(cov_first_access > 0, "cover access in the first cycle after reset");
    check(cov_take_flag_clear > 0, "cover frame flags cleared by a take");
    check(cov_push_bad > 0, "cover push refused by a check");
    check(cov_push_full > 0, "cover push refused by a full queue");
    check(cov_queue_space > 0, "cover queue space interrupt");
    check(cov_irq_masked > 0, "cover masked interrupt");
    check(cov_unmapped > 0, "cover unmapped write");
    check(cov_partial > 0, "cover partial write");
    check(cov_mesh_accept > 0, "cover accepted push with the mesh on");
    check(cov_mesh_refuse > 0, "cover refused push with the mesh on");
    check(cov_mesh_garbage > 0, "cover output size ignored with the mesh off");
    check(cov_mesh_drop4 > 0, "cover four mesh drops in one cycle");
    check(cov_w1c_pace > 0, "cover pace clear with a new pace event");
    check(cov_mesh_done > 0, "cover completion with mesh frame flags");
    check(cov_strip_accept > 0, "cover accepted push with strips on");
    check(cov_strip_refuse > 0, "cover refused push with strips on");
    check(cov_strip_ignored > 0, "cover strip registers ignored with strips off");
    if (STRIP_MIN_ROWS * 64 < STRIP_PIXELS) begin
      check(cov_strip_pixels > 0, "cover strips of 2048 and 4096 pixels");
    end

    $display("ctrl: %0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "ctrl: mismatches");
    $finish;
  end

endmodule
