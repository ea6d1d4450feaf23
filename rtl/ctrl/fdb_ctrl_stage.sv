// ============================================================================
// fdb_ctrl_stage.sv : job staging registers and push checks
// ============================================================================

module fdb_ctrl_stage
  import fdb_pkg::*;
#(
    parameter int STRB_BITS      = CSR_DATA_BITS / 8,
    parameter int WORD_ADDR_BITS = CSR_ADDR_BITS - 2
) (
    input logic i_clk,
    input logic i_rst_n,

    input  logic                      i_wr_en,
    input  logic [WORD_ADDR_BITS-1:0] i_wr_addr,
    input  logic [ CSR_DATA_BITS-1:0] i_wr_data,
    input  logic [     STRB_BITS-1:0] i_wr_strb,
    output logic                      o_wr_hit,
    input  logic [WORD_ADDR_BITS-1:0] i_rd_addr,
    output logic                      o_rd_hit,
    output logic [ CSR_DATA_BITS-1:0] o_rd_data,

    output job_t o_job,
    output logic o_job_ok
);

  // ==========================================================================
  // Register fields
  // ==========================================================================
  localparam int WORD_BITS = CSR_DATA_BITS;
  localparam int CAM_WORDS = 16;
  localparam int CAM_FX = 0;
  localparam int CAM_FY = 1;
  localparam int CAM_CX = 2;
  localparam int CAM_CY = 3;
  localparam int CAM_ROT = 4;
  localparam int CAM_TRANS = 13;

  localparam int MISC_NEAR = 0;
  localparam int MISC_FAR = 1;
  localparam int MISC_SIZE = 2;
  localparam int MISC_BLEND_THR = 3;
  localparam int MISC_BG_THR = 4;
  localparam int MISC_HOLE = 5;
  localparam int MISC_ISP_FRAME = 6;

  localparam int PLANE_HI = 1;
  localparam int PLANE_STRIDE_W = 2;
  localparam int PLANE_FIRST_ROW = int'(CSR_PLANE_BASE[7:4]);

  localparam int OUTPUT_SIZE = 0;
  localparam int OUTPUT_MESH = 1;
  localparam int OUTPUT_WORDS = 2;

  localparam int STRIP_WORD = int'(CSR_STRIP[4:2]);
  localparam int POSE_WORD = int'(CSR_POSE_BASE[4:2]);
  localparam int POSE_LAST = POSE_WORD + 2 * POSE_STRIDE / 4 - 1;
  localparam int STRIP_ROWS_LSB = 16;

  localparam int HOLE_EXPAND_LSB = 0;
  localparam int HOLE_NARROW_LSB = 4;
  localparam int ADDR_HI_BITS = AXI_ADDR_BITS - WORD_BITS;
  localparam int ALIGN_BITS = $clog2(BURST_BYTES);
  localparam int WIDTH_ALIGN = 6;
  localparam int KNOT_LOG2 = $clog2(KNOT_BYTES);
  localparam int KNOT_ROW_PAD = CELL_LOG2 - KNOT_LOG2;
  localparam int ROWS_BITS = CSR_DATA_BITS - STRIP_ROWS_LSB;

  localparam logic [31:0] FOCAL_MIN = 32'(64) << INTR_FRAC;
  localparam logic [31:0] FOCAL_MAX = 32'(8192) << INTR_FRAC;
  localparam logic [2:0] NARROW_MAX = 3'd4;

  typedef enum logic [2:0] {
    REGION_NONE,
    REGION_CAM,
    REGION_MISC,
    REGION_PLANE,
    REGION_OUTPUT,
    REGION_STRIP
  } region_e;

  typedef struct packed {
    region_e    region;
    logic [1:0] cam;
    logic [3:0] word;
    logic [3:0] plane;
  } decode_t;

  job_t                 stage_r;
  job_t                 stage_nxt;
  logic [ROWS_BITS-1:0] strip_rows_r;
  logic [ROWS_BITS-1:0] strip_rows_nxt;

  // ==========================================================================
  // Address decode
  // ==========================================================================
  function automatic decode_t decode(input logic [WORD_ADDR_BITS-1:0] word_addr);
    logic    [CSR_ADDR_BITS-1:2] addr;
    decode_t                     result;
    addr          = word_addr;
    result.region = REGION_NONE;
    result.cam    = addr[7:6];
    result.word   = addr[5:2];
    result.plane  = addr[7:4] - 4'(PLANE_FIRST_ROW);
    if (addr[11:8] == CSR_CAM_BASE[11:8]) begin
      result.region = REGION_CAM;
    end else if (addr[11:5] == CSR_NEAR[11:5] && addr[4:2] <= 3'(MISC_ISP_FRAME)) begin
      result.region = REGION_MISC;
      result.word   = {1'b0, addr[4:2]};
    end else if (addr[11:8] == CSR_PLANE_BASE[11:8] && addr[7:4] >= 4'(PLANE_FIRST_ROW) &&
                 int'(addr[7:4]) < PLANE_FIRST_ROW + NUM_PLANES &&
                 addr[3:2] <= 2'(PLANE_STRIDE_W)) begin
      result.region = REGION_PLANE;
      result.word   = {2'b00, addr[3:2]};
    end else if (addr[11:3] == CSR_OUT_SIZE[11:3] && int'(addr[2]) < OUTPUT_WORDS) begin
      result.region = REGION_OUTPUT;
      result.word   = {3'b000, addr[2]};
    end else if (addr[11:5] == CSR_STRIP[11:5] && int'(addr[4:2]) >= STRIP_WORD &&
                 int'(addr[4:2]) <= POSE_LAST) begin
      result.region = REGION_STRIP;
      result.word   = {1'b0, addr[4:2]};
    end
    return result;
  endfunction

  function automatic logic [WORD_BITS-1:0] merge(input logic [WORD_BITS-1:0] old,
                                                 input logic [WORD_BITS-1:0] data,
                                                 input logic [STRB_BITS-1:0] strb);
    logic [WORD_BITS-1:0] result;
    for (int b = 0; b < STRB_BITS; b++) begin
      result[8*b+:8] = strb[b] ? data[8*b+:8] : old[8*b+:8];
    end
    return result;
  endfunction

  // ==========================================================================
  // Camera and plane words
  // ==========================================================================
  typedef logic [CAM_WORDS-1:0][WORD_BITS-1:0] cam_words_t;

  function automatic cam_words_t cam_words(input camera_t cam);
    cam_words_t result;
    result[CAM_FX] = cam.fx;
    result[CAM_FY] = cam.fy;
    result[CAM_CX] = cam.cx;
    result[CAM_CY] = cam.cy;
    for (int k = 0; k < 9; k++) result[CAM_ROT+k] = cam.rot[k];
    for (int k = 0; k < 3; k++) result[CAM_TRANS+k] = cam.trans[k];
    return result;
  endfunction

  function automatic camera_t cam_from_words(input cam_words_t words);
    camera_t result;
    result.fx = words[CAM_FX];
    result.fy = words[CAM_FY];
    result.cx = words[CAM_CX];
    result.cy = words[CAM_CY];
    for (int k = 0; k < 9; k++) result.rot[k] = words[CAM_ROT+k];
    for (int k = 0; k < 3; k++) result.trans[k] = words[CAM_TRANS+k];
    return result;
  endfunction

  // Plane and pose table bases keep address bits [31:0] in LO and the rest in
  // byte 0 of HI
  function automatic logic [AXI_ADDR_BITS-1:0] addr_write(
      input logic [AXI_ADDR_BITS-1:0] addr, input logic high, input logic [WORD_BITS-1:0] data,
      input logic [STRB_BITS-1:0] strb);
    logic [AXI_ADDR_BITS-1:0] result;
    result = addr;
    if (!high) begin
      result[WORD_BITS-1:0] = merge(addr[WORD_BITS-1:0], data, strb);
    end else if (strb[0]) begin
      result[AXI_ADDR_BITS-1:WORD_BITS] = data[ADDR_HI_BITS-1:0];
    end
    return result;
  endfunction

  function automatic logic [WORD_BITS-1:0] addr_read(input logic [AXI_ADDR_BITS-1:0] addr,
                                                     input logic high);
    return high ? WORD_BITS'(addr[AXI_ADDR_BITS-1:WORD_BITS]) : addr[WORD_BITS-1:0];
  endfunction

  function automatic plane_t plane_write(input plane_t plane, input logic [1:0] word,
                                         input logic [WORD_BITS-1:0] data,
                                         input logic [STRB_BITS-1:0] strb);
    plane_t result;
    result = plane;
    if (int'(word) == PLANE_STRIDE_W) begin
      result.stride = merge(plane.stride, data, strb);
    end else begin
      result.addr = addr_write(plane.addr, word == 2'(PLANE_HI), data, strb);
    end
    return result;
  endfunction

  function automatic logic [WORD_BITS-1:0] plane_read(input plane_t plane, input logic [1:0] word);
    return (int'(word) == PLANE_STRIDE_W) ? plane.stride :
        addr_read(plane.addr, word == 2'(PLANE_HI));
  endfunction

  // STRIP keeps ENABLE in bit 0 and STRIP_ROWS in the upper half
  function automatic logic [WORD_BITS-1:0] strip_read(input logic enable,
                                                      input logic [ROWS_BITS-1:0] rows);
    logic [WORD_BITS-1:0] result;
    result                            = '0;
    result[0]                         = enable;
    result[STRIP_ROWS_LSB+:ROWS_BITS] = rows;
    return result;
  endfunction

  // The pose words follow STRIP as LO and HI of reference 0, then of reference 1
  function automatic logic [1:0] pose_word(input logic [3:0] word);
    return 2'(int'(word) - POSE_WORD);
  endfunction

  // ==========================================================================
  // Register write
  // ==========================================================================
  decode_t wr_dec;
  decode_t rd_dec;

  assign wr_dec   = decode(i_wr_addr);
  assign rd_dec   = decode(i_rd_addr);
  assign o_wr_hit = (wr_dec.region != REGION_NONE);
  assign o_rd_hit = (rd_dec.region != REGION_NONE);

  always_comb begin
    logic       [  WORD_BITS-1:0] hole_word;
    logic       [  WORD_BITS-1:0] strip_word;
    logic       [QDEPTH_BITS-1:0] thr_word;
    logic       [            1:0] pose;
    cam_words_t                   cam_word;

    stage_nxt      = stage_r;
    strip_rows_nxt = strip_rows_r;
    cam_word       = '0;
    hole_word      = '0;
    strip_word     = '0;
    thr_word       = '0;
    pose           = '0;

    if (i_wr_en) begin
      unique case (wr_dec.region)
        REGION_CAM: begin
          cam_word                  = cam_words(stage_r.cam[wr_dec.cam]);
          cam_word[wr_dec.word]     = merge(cam_word[wr_dec.word], i_wr_data, i_wr_strb);
          stage_nxt.cam[wr_dec.cam] = cam_from_words(cam_word);
        end

        REGION_MISC: begin
          unique case (int'(wr_dec.word))
            MISC_NEAR: stage_nxt.near_mm = merge(stage_r.near_mm, i_wr_data, i_wr_strb);
            MISC_FAR:  stage_nxt.far_mm = merge(stage_r.far_mm, i_wr_data, i_wr_strb);
            MISC_SIZE: begin
              {stage_nxt.height, stage_nxt.width} =
                  merge({stage_r.height, stage_r.width}, i_wr_data, i_wr_strb);
            end
            MISC_BLEND_THR: begin
              thr_word = QDEPTH_BITS'(merge(WORD_BITS'(stage_r.blend_thr), i_wr_data, i_wr_strb));
              stage_nxt.blend_thr = thr_word;
            end
            MISC_BG_THR: begin
              thr_word = QDEPTH_BITS'(merge(WORD_BITS'(stage_r.bg_thr), i_wr_data, i_wr_strb));
              stage_nxt.bg_thr = thr_word;
            end
            MISC_HOLE: begin
              hole_word[HOLE_EXPAND_LSB+:2] = stage_r.expand;
              hole_word[HOLE_NARROW_LSB+:3] = stage_r.narrow;
              hole_word                     = merge(hole_word, i_wr_data, i_wr_strb);
              stage_nxt.expand              = hole_word[HOLE_EXPAND_LSB+:2];
              stage_nxt.narrow              = hole_word[HOLE_NARROW_LSB+:3];
            end
            default:   stage_nxt.isp_frame = merge(stage_r.isp_frame, i_wr_data, i_wr_strb);
          endcase
        end

        REGION_PLANE: begin
          for (int p = 0; p < NUM_PLANES; p++) begin
            if (wr_dec.plane == 4'(p)) begin
              stage_nxt.plane[p] =
                  plane_write(stage_r.plane[p], wr_dec.word[1:0], i_wr_data, i_wr_strb);
            end
          end
        end

        REGION_OUTPUT: begin
          if (int'(wr_dec.word) == OUTPUT_SIZE) begin
            {stage_nxt.out_height, stage_nxt.out_width} =
                merge({stage_r.out_height, stage_r.out_width}, i_wr_data, i_wr_strb);
          end else if (int'(wr_dec.word) == OUTPUT_MESH && i_wr_strb[0]) begin
            stage_nxt.mesh_en = i_wr_data[0];
          end
        end

        REGION_STRIP: begin
          if (int'(wr_dec.word) == STRIP_WORD) begin
            strip_word         = strip_read(stage_r.strip_en, strip_rows_r);
            strip_word         = merge(strip_word, i_wr_data, i_wr_strb);
            stage_nxt.strip_en = strip_word[0];
            strip_rows_nxt     = strip_word[STRIP_ROWS_LSB+:ROWS_BITS];
          end else begin
            pose = pose_word(wr_dec.word);
            stage_nxt.pose_addr[pose[1]] =
                addr_write(stage_r.pose_addr[pose[1]], pose[0], i_wr_data, i_wr_strb);
          end
        end

        default: ;
      endcase
    end

    // The sequence number is filled in at the push, the strip counts below
    stage_nxt.seq        = '0;
    stage_nxt.strip_log2 = '0;
    stage_nxt.strips     = '0;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      stage_r      <= '0;
      strip_rows_r <= '0;
    end else begin
      stage_r      <= stage_nxt;
      strip_rows_r <= strip_rows_nxt;
    end
  end

  // ==========================================================================
  // Strip counts
  // ==========================================================================
  // STRIP_ROWS of an accepted job has exactly one bit set, so an OR over its
  // set bits gives both log2(STRIP_ROWS) and H >> log2 without a shifter.
  // Other values are refused by the push checks.
  logic [STRIP_LOG2_BITS-1:0] strip_log2;
  logic [ STRIP_IDX_BITS-1:0] strips;
  logic [STRIP_LOG2_BITS-1:0] strip_log2_r;
  logic [ STRIP_IDX_BITS-1:0] strips_r;

  always_comb begin
    logic [DIM_BITS-1:0] quotient;
    quotient   = '0;
    strip_log2 = STRIP_LOG2_BITS'(Y_BITS);
    strips     = STRIP_IDX_BITS'(1);
    if (stage_r.strip_en) begin
      strip_log2 = '0;
      for (int k = 0; k < ROWS_BITS; k++) begin
        if (strip_rows_r[k]) begin
          strip_log2 = strip_log2 | STRIP_LOG2_BITS'(k);
          quotient   = quotient | (stage_r.height >> k);
        end
      end
      if (quotient != '0) begin
        strips = STRIP_IDX_BITS'(quotient);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      strip_log2_r <= STRIP_LOG2_BITS'(Y_BITS);
      strips_r     <= STRIP_IDX_BITS'(1);
    end else begin
      strip_log2_r <= strip_log2;
      strips_r     <= strips;
    end
  end

  // The mesh-off job takes the frame size whatever OUT_SIZE holds
  always_comb begin
    o_job            = stage_r;
    o_job.strip_log2 = strip_log2_r;
    o_job.strips     = strips_r;
    if (!stage_r.mesh_en) begin
      o_job.out_width  = stage_r.width;
      o_job.out_height = stage_r.height;
    end
  end

  // ==========================================================================
  // Register read
  // ==========================================================================
  always_comb begin
    cam_words_t       cam_word;
    logic       [1:0] pose;

    o_rd_data = '0;
    cam_word  = '0;
    pose      = '0;
    unique case (rd_dec.region)
      REGION_CAM: begin
        cam_word  = cam_words(stage_r.cam[rd_dec.cam]);
        o_rd_data = cam_word[rd_dec.word];
      end

      REGION_MISC: begin
        unique case (int'(rd_dec.word))
          MISC_NEAR:      o_rd_data = stage_r.near_mm;
          MISC_FAR:       o_rd_data = stage_r.far_mm;
          MISC_SIZE:      o_rd_data = {stage_r.height, stage_r.width};
          MISC_BLEND_THR: o_rd_data = WORD_BITS'(stage_r.blend_thr);
          MISC_BG_THR:    o_rd_data = WORD_BITS'(stage_r.bg_thr);
          MISC_HOLE: begin
            o_rd_data[HOLE_EXPAND_LSB+:2] = stage_r.expand;
            o_rd_data[HOLE_NARROW_LSB+:3] = stage_r.narrow;
          end
          default:        o_rd_data = stage_r.isp_frame;
        endcase
      end

      REGION_PLANE: begin
        for (int p = 0; p < NUM_PLANES; p++) begin
          if (rd_dec.plane == 4'(p)) begin
            o_rd_data = plane_read(stage_r.plane[p], rd_dec.word[1:0]);
          end
        end
      end

      REGION_OUTPUT: begin
        if (int'(rd_dec.word) == OUTPUT_SIZE) begin
          o_rd_data = {stage_r.out_height, stage_r.out_width};
        end else begin
          o_rd_data[0] = stage_r.mesh_en;
        end
      end

      REGION_STRIP: begin
        if (int'(rd_dec.word) == STRIP_WORD) begin
          o_rd_data = strip_read(stage_r.strip_en, strip_rows_r);
        end else begin
          pose      = pose_word(rd_dec.word);
          o_rd_data = addr_read(stage_r.pose_addr[pose[1]], pose[0]);
        end
      end

      default: ;
    endcase
  end

  // ==========================================================================
  // Push checks
  // ==========================================================================
  // The checks take two register stages. Consecutive register writes are at
  // least three cycles apart, so the result has settled before any push.
  typedef struct packed {
    logic                  width;
    logic                  height;
    logic                  out_width;
    logic                  out_height;
    logic [NUM_PLANES-1:0] align;
    logic [NUM_PLANES-1:0] stride;
    logic                  planes;
    logic                  narrow;
    logic [3:0]            focal;
    logic                  strip_rows;
    logic                  strip_pixels;
    logic [1:0]            pose_align;
  } checks_t;

  // Narrowest frame whose strips of 2^k rows reach STRIP_PIX_MIN pixels
  function automatic int strip_width_min(input int k);
    return (STRIP_PIX_MIN + (1 << k) - 1) >> k;
  endfunction

  checks_t checks;
  checks_t checks_r;
  logic    job_ok_r;

  always_comb begin
    logic [  DIM_BITS:0] row_bytes;
    logic [DIM_BITS-1:0] knot_row_last;
    logic                mesh_off;
    logic                strip_off;
    logic                strip_wide;

    row_bytes = {stage_r.width, 1'b0};
    mesh_off = !stage_r.mesh_en;
    strip_off = !stage_r.strip_en;

    // A knot row holds 8 * (OUT_W / 32 + 1) bytes. The stride is compared
    // with the offset of its last byte instead, which needs no adder.
    knot_row_last = {
      {KNOT_ROW_PAD{1'b0}}, stage_r.out_width[DIM_BITS-1:CELL_LOG2], {KNOT_LOG2{1'b1}}
    };

    checks.width  = (stage_r.width[WIDTH_ALIGN-1:0] == '0) &&
                    (stage_r.width >= DIM_BITS'(64)) &&
                    (stage_r.width <= DIM_BITS'(MAX_WIDTH));
    checks.height = !stage_r.height[0] &&
                    (stage_r.height >= DIM_BITS'(2)) &&
                    (stage_r.height <= DIM_BITS'(MAX_HEIGHT));
    checks.out_width  = mesh_off || ((stage_r.out_width[WIDTH_ALIGN-1:0] == '0) &&
                                     (stage_r.out_width >= DIM_BITS'(64)) &&
                                     (stage_r.out_width <= stage_r.width));
    checks.out_height = mesh_off || (!stage_r.out_height[0] &&
                                     (stage_r.out_height >= DIM_BITS'(2)) &&
                                     (stage_r.out_height <= stage_r.height));
    for (int p = 0; p < NUM_PLANES; p++) begin
      checks.align[p] = (stage_r.plane[p].addr[ALIGN_BITS-1:0] == '0) &&
                        (stage_r.plane[p].stride[ALIGN_BITS-1:0] == '0);
      if (4'(p) == PLANE_E0_M || 4'(p) == PLANE_E1_M) begin
        checks.align[p]  = mesh_off || checks.align[p];
        checks.stride[p] = mesh_off || (stage_r.plane[p].stride > 32'(knot_row_last));
      end else begin
        checks.stride[p] = (stage_r.plane[p].stride >= 32'(row_bytes));
      end
    end
    checks.planes = (stage_r.near_mm != '0) && (stage_r.near_mm < stage_r.far_mm);
    checks.narrow = (stage_r.narrow != '0) && (stage_r.narrow <= NARROW_MAX);
    for (int c = 0; c < 4; c++) begin
      checks.focal[c] = (stage_r.cam[c].fx >= FOCAL_MIN) && (stage_r.cam[c].fx <= FOCAL_MAX) &&
                        (stage_r.cam[c].fy >= FOCAL_MIN) && (stage_r.cam[c].fy <= FOCAL_MAX);
    end

    // Strips, checked only while enabled
    strip_wide = 1'b0;
    for (int k = 0; k < ROWS_BITS; k++) begin
      if (strip_rows_r[k] && stage_r.width >= DIM_BITS'(strip_width_min(k))) begin
        strip_wide = 1'b1;
      end
    end
    checks.strip_rows = strip_off || ((strip_rows_r & (strip_rows_r - 1'b1)) == '0 &&
                                      strip_rows_r >= ROWS_BITS'(STRIP_MIN) &&
                                      strip_rows_r <= ROWS_BITS'(STRIP_MAX));
    checks.strip_pixels = strip_off || strip_wide;
    for (int r = 0; r < 2; r++) begin
      checks.pose_align[r] = strip_off || (stage_r.pose_addr[r][ALIGN_BITS-1:0] == '0);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      checks_r <= '0;
      job_ok_r <= 1'b0;
    end else begin
      checks_r <= checks;
      job_ok_r <= &checks_r;
    end
  end

  assign o_job_ok = job_ok_r;

  // ==========================================================================
  // Assertions
  // ==========================================================================
`ifndef SYNTHESIS
  a_check_settled :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_wr_en |-> (job_ok_r == (&checks)))
  else $error("register write arrived before the push checks settled");
  a_seq_zero :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) stage_r.seq == '0)
  else $error("staging sequence field not zero");
  a_strip_log2_exact :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (i_wr_en && job_ok_r && stage_r.strip_en) |->
      ((ROWS_BITS'(1) << strip_log2_r) == strip_rows_r &&
       strips_r == STRIP_IDX_BITS'((stage_r.height < strip_rows_r) ?
                                   DIM_BITS'(1) : stage_r.height >> strip_log2_r)))
  else $error("strip counts of an accepted STRIP_ROWS not exact");
  a_strips_settled :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_wr_en |-> (strip_log2_r == strip_log2 && strips_r == strips))
  else $error("register write arrived before the strip counts settled");
`endif

endmodule
