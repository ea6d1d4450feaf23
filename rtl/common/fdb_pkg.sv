// ============================================================================
// fdb_pkg.sv : Farandole-DIBR parameters, formats and types
// ============================================================================

`ifndef FDB_MAX_WIDTH
`define FDB_MAX_WIDTH 2048
`endif
`ifndef FDB_BAND
`define FDB_BAND 32
`endif
`ifndef FDB_DEPTH_BITS
`define FDB_DEPTH_BITS 12
`endif
`ifndef FDB_MESH_ROWS
`define FDB_MESH_ROWS 32
`endif

package fdb_pkg;

  // ==========================================================================
  // Build parameters
  // ==========================================================================
  localparam int MAX_WIDTH      = `FDB_MAX_WIDTH;
  localparam int MAX_HEIGHT     = 2048;
  localparam int BAND           = `FDB_BAND;
  localparam int DEPTH_BITS     = `FDB_DEPTH_BITS;
  localparam int RD_OUTSTANDING = 32;
  localparam int MESH_ROWS      = `FDB_MESH_ROWS;

  // ==========================================================================
  // Derived sizes
  // ==========================================================================
  localparam int X_BITS         = $clog2(MAX_WIDTH);
  localparam int Y_BITS         = $clog2(MAX_HEIGHT);
  localparam int DIM_BITS       = 16;
  localparam int SEQ_BITS       = 16;
  localparam int CODE_MAX       = (1 << DEPTH_BITS) - 1;

  localparam int DBAND_ROWS     = 3 * BAND;
  localparam int TEX_ROWS       = ((3 * BAND > 2 * BAND + 16) ? 3 * BAND : 2 * BAND + 16) + MESH_ROWS;
  localparam int TEX_CROWS      = TEX_ROWS / 2;
  localparam int ZROWS          = MESH_ROWS + 4;

  // ==========================================================================
  // Running row numbers
  // ==========================================================================
  // Running rows, releases and knot rows wrap, and two of them are compared
  // only through their difference at this width. No distance exceeds two
  // frames of MAX_HEIGHT rows plus the texture ring (ROW_SPAN), half of that
  // in CbCr rows (CROW_SPAN), or the knot rows that a mesh unit holds
  // (KNOT_SLOTS), and the top level checks the literals against these
  // bounds. Testbenches read the literals from this file.
  localparam int ROW_BITS       = 14;
  localparam int CROW_BITS      = 13;
  localparam int KNOT_ROW_BITS  = 3;
  localparam int ROW_SPAN       = 2 * MAX_HEIGHT + TEX_ROWS;
  localparam int CROW_SPAN      = (ROW_SPAN + 1) / 2;
  localparam int KNOT_SLOTS     = 3;
  localparam int DBAND_SLOT_BITS = $clog2(DBAND_ROWS);
  localparam int TEX_SLOT_BITS  = $clog2(TEX_ROWS);
  localparam int TEX_CSLOT_BITS = $clog2(TEX_CROWS);
  localparam int ZSLOT_BITS     = $clog2(ZROWS);

  // ==========================================================================
  // Strips
  // ==========================================================================
  // STRIP_MIN covers the source rows of one output row's window, so that a
  // window meets at most two strips. Running strip numbers only address and
  // check slots, by equality.
  localparam int STRIP_SPAN      = ZROWS + 2 * BAND + 2;
  localparam int STRIP_MIN_LOG2  = $clog2(STRIP_SPAN);
  localparam int STRIP_MIN       = 1 << STRIP_MIN_LOG2;
  localparam int STRIP_PIX_MIN   = 4096;
  localparam int STRIP_MAX       = MAX_HEIGHT;
  localparam int STRIP_LOG2_BITS = 4;
  localparam int STRIP_IDX_BITS  = $clog2(MAX_HEIGHT / STRIP_MIN) + 1;
  localparam int STRIP_RUN_BITS  = 8;
  localparam int STRIP_SLOTS     = 4;
  localparam int STRIP_SLOT_BITS = $clog2(STRIP_SLOTS);
  localparam int POSE_ENTRY_BYTES = 64;
  localparam int POSE_ENTRY_BEATS = 2;
  localparam int POSE_BUF_ENTRIES = 8;

  // ==========================================================================
  // Sample and word formats
  // ==========================================================================
  localparam int PIX_BITS       = 10;
  localparam int WORD_PIX       = 16;
  localparam int DWORD_BITS     = WORD_PIX * DEPTH_BITS;
  localparam int ENTRY_BITS     = DEPTH_BITS + 1;
  localparam int EWORD_BITS     = WORD_PIX * ENTRY_BITS;
  localparam int TWORD_BITS     = WORD_PIX * PIX_BITS;
  localparam int WORDS_PER_ROW  = MAX_WIDTH / WORD_PIX;
  localparam int WORD_IDX_BITS  = $clog2(WORDS_PER_ROW);
  localparam int CWORDS_PER_ROW = MAX_WIDTH / 2 / (WORD_PIX / 2);

  // ==========================================================================
  // AXI
  // ==========================================================================
  localparam int AXI_ADDR_BITS  = 40;
  localparam int AXI_DATA_BITS  = 256;
  localparam int AXI_STRB_BITS  = AXI_DATA_BITS / 8;
  localparam int AXI_LEN_BITS   = 8;
  localparam int RD_ID_BITS     = $clog2(RD_OUTSTANDING);
  localparam int WR_ID_BITS     = 1;
  localparam int BURST_BYTES    = 256;
  localparam int BURST_BEATS    = BURST_BYTES / (AXI_DATA_BITS / 8);
  localparam int CSR_ADDR_BITS  = 12;
  localparam int CSR_DATA_BITS  = 32;

  localparam logic [1:0] AXI_RESP_OKAY   = 2'b00;
  localparam logic [1:0] AXI_RESP_SLVERR = 2'b10;
  localparam logic [1:0] AXI_BURST_INCR  = 2'b01;
  localparam logic [2:0] AXI_SIZE_32B    = 3'd5;

  // ==========================================================================
  // Job register formats
  // ==========================================================================
  localparam int INTR_FRAC      = 16;  // fx fy cx cy, unsigned Q16.16 pixels
  localparam int ROT_FRAC       = 30;  // rotation entries, signed Q2.30
  localparam int TRANS_FRAC     = 20;  // translation, signed Q12.20 mm
  localparam int PLANE_FRAC     = 16;  // near and far, unsigned Q16.16 mm
  localparam int QDEPTH_FRAC    = 4;   // eye inverse depth, unsigned Q20.4 code units
  localparam int QDEPTH_BITS    = 24;
  localparam int WEIGHT_BITS    = 11;  // blend weight, 1024 is exactly one
  localparam int WEIGHT_ONE     = 1024;
  localparam int NUM_PLANES     = 12;

  typedef enum logic [3:0] {
    PLANE_R0_Y = 4'd0,
    PLANE_R0_C = 4'd1,
    PLANE_R0_D = 4'd2,
    PLANE_R1_Y = 4'd3,
    PLANE_R1_C = 4'd4,
    PLANE_R1_D = 4'd5,
    PLANE_E0_Y = 4'd6,
    PLANE_E0_C = 4'd7,
    PLANE_E1_Y = 4'd8,
    PLANE_E1_C = 4'd9,
    PLANE_E0_M = 4'd10,
    PLANE_E1_M = 4'd11
  } plane_e;

  typedef struct packed {
    logic [31:0] fx;
    logic [31:0] fy;
    logic [31:0] cx;
    logic [31:0] cy;
    logic [8:0][31:0] rot;     // row-major, rot[0] is R00
    logic [2:0][31:0] trans;
  } camera_t;

  typedef struct packed {
    logic [AXI_ADDR_BITS-1:0] addr;
    logic [31:0]              stride;
  } plane_t;

  // Cameras: 0 reference 0, 1 reference 1, 2 eye 0, 3 eye 1
  typedef struct packed {
    logic [SEQ_BITS-1:0]            seq;
    camera_t [3:0]                  cam;
    logic [31:0]                    near_mm;
    logic [31:0]                    far_mm;
    logic [DIM_BITS-1:0]            width;
    logic [DIM_BITS-1:0]            height;
    logic                           mesh_en;
    logic [DIM_BITS-1:0]            out_width;   // equal to width when the mesh is off
    logic [DIM_BITS-1:0]            out_height;  // equal to height when the mesh is off
    logic [QDEPTH_BITS-1:0]         blend_thr;
    logic [QDEPTH_BITS-1:0]         bg_thr;
    logic [1:0]                     expand;
    logic [2:0]                     narrow;
    logic [1:0][SEQ_BITS-1:0]       isp_frame;
    plane_t [NUM_PLANES-1:0]        plane;
    logic                           strip_en;
    logic [STRIP_LOG2_BITS-1:0]     strip_log2;  // Y_BITS when strips are off
    logic [STRIP_IDX_BITS-1:0]      strips;      // NS, 1 when strips are off
    logic [1:0][AXI_ADDR_BITS-1:0]  pose_addr;   // pose table base per reference
  } job_t;

  // One pose table entry, words 0 to 11, in the formats of camera_t
  typedef struct packed {
    logic [8:0][31:0] rot;
    logic [2:0][31:0] trans;
  } pose_t;

  // ==========================================================================
  // Map table format
  // ==========================================================================
  // Entries are signed two's complement. Rows 0 and 1 carry MAP_XY_FRAC
  // fraction bits in the base and MAP_H1_XY_FRAC in the increment, row 2
  // carries MAP_W_FRAC in both. The increment needs the extra bits because
  // the evaluator multiplies it by code and column together.
  localparam int MAP_BITS       = 48;
  localparam int MAP_XY_FRAC    = 28;
  localparam int MAP_H1_XY_FRAC = 40;
  localparam int MAP_W_FRAC     = 44;

  typedef logic signed [MAP_BITS-1:0] map_entry_t;

  typedef struct packed {
    map_entry_t [8:0] h0;      // base, row-major
    map_entry_t [8:0] h1;      // increment per code, row-major
  } map_t;

  // Eye inverse depth constants of one reverse map
  typedef struct packed {
    logic signed [MAP_BITS-1:0] c0;   // 1 - t'z * w_far, MAP_W_FRAC
    logic signed [MAP_BITS-1:0] c1;   // -t'z * dw, MAP_W_FRAC
  } qconst_t;

  localparam int G_BITS         = 28;  // w_far / dw, unsigned Q20.8
  localparam int G_FRAC         = 8;

  // One table bank: the shadowed job and the frame-level results. The maps
  // live in the strip slots.
  typedef struct packed {
    logic                           valid;
    job_t                           job;
    logic [STRIP_RUN_BITS-1:0]      strip_base; // running number of strip 0
    logic [G_BITS-1:0]              g;
    logic [1:0][WEIGHT_BITS-1:0]    weight;     // weight of reference 0, per eye
    logic [3:0]                     dir_left;   // per 2*eye + ref, expansion toward -x
    logic                           pose_flag;
  } bank_t;

  // One strip slot of one reference, indexed by eye. A consumer uses a slot
  // only while its valid bit is set and run equals the strip it wants. Each
  // reverse map has its own valid bit, so the reverse warpers of eye 0 can
  // start before the maps of eye 1 are final.
  typedef struct packed {
    logic                           fwd_valid;
    logic [1:0]                     rev_valid;  // per eye
    logic [STRIP_RUN_BITS-1:0]      run;
    map_t [1:0]                     fwd;        // reference to eye
    map_t [1:0]                     rev;        // eye to reference
    qconst_t [1:0]                  qc;
  } strip_t;

  // Strip index within its frame of frame row y
  // Only the strip fields of the job are read.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [STRIP_IDX_BITS-1:0] strip_of_row(input logic [Y_BITS-1:0] y,
                                                             input job_t job);
    logic [Y_BITS-1:0] index;
    index = y >> job.strip_log2;
    if (index >= Y_BITS'(job.strips)) begin
      return job.strips - 1'b1;
    end
    return STRIP_IDX_BITS'(index);
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // ==========================================================================
  // Projective evaluator
  // ==========================================================================
  localparam int POS_FRAC       = 8;
  localparam int POS_BITS       = 24;
  localparam int XT_SHIFT       = MAP_XY_FRAC - 16;
  localparam int XT_BITS        = 40;
  localparam int W_MIN_MSB      = 30;
  localparam int RECIP_IN_BITS  = 48;
  localparam int RECIP_BITS     = 31;
  localparam int RECIP_FRAC     = 30;
  localparam int RECIP_IDX_BITS = 10;
  localparam int RECIP_SEED_BITS = 16;
  localparam int RESEED_PERIOD  = 64;

  typedef logic signed [POS_BITS-1:0] pos_t;

  // ==========================================================================
  // Mesh output grid
  // ==========================================================================
  // A knot is two little-endian signed 32-bit words (x, then y) with
  // KNOT_FRAC fraction bits, saturated to KNOT_BITS on load. Knot column
  // values down a cell carry CELL_LOG2 more fraction bits, and positions
  // along a row twice that, so bilinear interpolation is exact.
  localparam int KNOT_BYTES     = 8;
  localparam int KNOT_FRAC      = 8;
  localparam int KNOT_BITS      = 21;  // signed, +-4096 pixels
  localparam int CELL_LOG2      = 5;
  localparam int CELL           = 1 << CELL_LOG2;
  localparam int MESH_FRAC      = KNOT_FRAC + 2 * CELL_LOG2;
  localparam int MPOS_BITS      = KNOT_BITS + 2 * CELL_LOG2 + 1;
  localparam int MESH_KNOTS_MAX = MAX_WIDTH / CELL + 1;
  localparam int MESH_KROWS_MAX = MAX_HEIGHT / CELL + 1;
  localparam int PACE_SLACK     = (BAND - 1 < ((BAND > 16) ? BAND : 16) - 8) ?
                                  BAND - 1 : ((BAND > 16) ? BAND : 16) - 8;

  typedef logic signed [MPOS_BITS-1:0] mpos_t;

  // Row header: the clamped, rounded pinhole row range of one output row
  typedef struct packed {
    logic              lit;    // some knot of the row rounds inside rows 0 to H-1
    logic [Y_BITS-1:0] y_lo;
    logic [Y_BITS-1:0] y_hi;
  } mrange_t;

  // Cell seed: p at the cell's first pixel and its step per pixel along the row
  typedef struct packed {
    mpos_t x;
    mpos_t y;
    mpos_t dx;
    mpos_t dy;
  } mseed_t;

  // Mesh unit to reverse warper: one header, then OUT_W / CELL seeds per row
  typedef struct packed {
    logic    head;
    mrange_t range;
    mseed_t  seed;
  } mitem_t;

  // ==========================================================================
  // Temporal hole filling
  // ==========================================================================
  // A history word is {age, qi}, with qi the eye inverse depth in whole code
  // units, rounded half up and saturated. A word of zero is no history. The
  // history evaluator takes q in Q14.4 and maps no pixel of larger q.
  localparam int HWORD_BITS     = 16;
  localparam int HAGE_BITS      = 3;
  localparam int HQI_BITS       = 13;
  localparam int HQI_MAX        = (1 << HQI_BITS) - 1;
  localparam int HQ_BITS        = 18;
  localparam int HQ_SHIFT_XY    = MAP_H1_XY_FRAC + QDEPTH_FRAC - MAP_XY_FRAC;
  localparam int HQ_SHIFT_W     = QDEPTH_FRAC;
  localparam int AGE_LIMIT_BITS = 3;
  localparam int HSPAN_PIX      = BURST_BYTES / 2;
  localparam int HSPANS         = MAX_WIDTH / HSPAN_PIX;

  function automatic int hist_rows(input int band);
    return (3 * band > 2 * band + 16) ? 3 * band : 2 * band + 16;
  endfunction

  function automatic int hist_crows(input int band);
    return hist_rows(band) / 2;
  endfunction

  localparam int HROWS          = hist_rows(BAND);
  localparam int HCROWS         = hist_crows(BAND);
  localparam int HSLOT_BITS     = $clog2(HROWS);
  localparam int HCSLOT_BITS    = $clog2(HCROWS);

  typedef struct packed {
    logic [HAGE_BITS-1:0] age;
    logic [HQI_BITS-1:0]  qi;
  } hword_t;

  // History streams of the second read port, and the planes of a frame record
  typedef enum logic [2:0] {
    HPLANE_E0_Y = 3'd0,
    HPLANE_E0_C = 3'd1,
    HPLANE_E0_H = 3'd2,
    HPLANE_E1_Y = 3'd3,
    HPLANE_E1_C = 3'd4,
    HPLANE_E1_H = 3'd5
  } hplane_e;

  localparam int NUM_HPLANES    = 6;

  // Temporal job fields, staged beside job_t
  typedef struct packed {
    logic                       enable;
    logic [AGE_LIMIT_BITS-1:0]  age_limit;   // 1 to 7
    logic [QDEPTH_BITS-1:0]     thr;         // history depth threshold, Q20.4
    pose_t                      motion;      // previous rig to this rig
    plane_t [1:0]               hist;        // history plane per eye
  } tjob_t;

  // Frame record: what a job keeps of the job taken before it
  typedef struct packed {
    logic                       usable;
    camera_t [1:0]              cam;         // previous eye cameras
    plane_t [NUM_HPLANES-1:0]   plane;       // previous planes, by hplane_e
  } hrec_t;

  // ==========================================================================
  // Streams between units
  // ==========================================================================
  typedef logic [DEPTH_BITS-1:0] code_t;
  typedef logic [PIX_BITS-1:0]   pix_t;
  typedef logic [QDEPTH_BITS-1:0] qdepth_t;

  // Warped depth entry: a code and the strip tag of its source row. Entries
  // are ordered by the key {code, inverted tag}, so that an empty entry (all
  // zero) lies below every valid one and tag 0 wins a tie.
  typedef struct packed {
    code_t code;
    logic  tag;
  } entry_t;

  typedef logic [ENTRY_BITS-1:0] key_t;

  function automatic key_t depth_key(input entry_t entry);
    return {entry.code, !entry.tag};
  endfunction

  function automatic entry_t key_entry(input key_t key);
    return '{code: key[ENTRY_BITS-1:1], tag: !key[0]};
  endfunction

  typedef struct packed {
    logic                     chroma;     // 0 luma plane, 1 CbCr plane
    logic [TEX_SLOT_BITS-1:0] slot;       // ring slot, CbCr rows use the low TEX_CSLOT_BITS
    logic [WORD_IDX_BITS-1:0] word;
    logic [TWORD_BITS-1:0]    data;
  } tex_wr_t;

  // Reverse warper output and blender output, one eye pixel
  typedef struct packed {
    logic    outside;    // round(p) outside the eye view, written black
    logic    valid;
    pix_t    y;
    pix_t    cb;
    pix_t    cr;
    qdepth_t q;
  } epix_t;

  // Hole filler output, one eye pixel; chroma is meaningful on even rows and columns
  typedef struct packed {
    pix_t y;
    pix_t cb;
    pix_t cr;
  } opix_t;

  // Hole filler to temporal filler: the pixel, its class and its depth
  typedef struct packed {
    logic    filled;     // 0 seen by a reference, 1 filled spatially
    opix_t   pix;
    qdepth_t q;
  } tpix_t;

  // ==========================================================================
  // Per-frame flags and counters
  // ==========================================================================
  typedef struct packed {
    logic mesh_pace;
    logic mesh;
    logic win_drop;
    logic band_drop;
    logic pose;
    logic isp_short;
    logic wr_err;
    logic rd_err;
  } fflags_t;

  localparam int FFLAG_BITS = $bits(fflags_t);

  // ==========================================================================
  // Register map, byte offsets
  // ==========================================================================
  localparam logic [CSR_ADDR_BITS-1:0] CSR_ID          = 12'h000;
  localparam logic [CSR_ADDR_BITS-1:0] CSR_BUILD       = 12'h004;
  localparam logic [CSR_ADDR_BITS-1:0] CSR_CTRL        = 12'h008;
  localparam logic [CSR_ADDR_BITS-1:0] CSR_STATUS      = 12'h00C;
  localparam logic [CSR_ADDR_BITS-1:0] CSR_IRQ_STATUS  = 12'h010;
  localparam logic [CSR_ADDR_BITS-1:0] CSR_IRQ_ENABLE  = 12'h014;
  localparam logic [CSR_ADDR_BITS-1:0] CSR_ERR_FLAGS   = 12'h018;
  localparam logic [CSR_ADDR_BITS-1:0] CSR_JOB_SEQ     = 12'h01C;
  localparam logic [CSR_ADDR_BITS-1:0] CSR_CNT_BAND    = 12'h020;
  localparam logic [CSR_ADDR_BITS-1:0] CSR_CNT_WIN     = 12'h024;
  localparam logic [CSR_ADDR_BITS-1:0] CSR_CNT_RD_ERR  = 12'h028;
  localparam logic [CSR_ADDR_BITS-1:0] CSR_CNT_WR_ERR  = 12'h02C;
  localparam logic [CSR_ADDR_BITS-1:0] CSR_CNT_REFUSED = 12'h030;
  localparam logic [CSR_ADDR_BITS-1:0] CSR_CNT_FRAMES  = 12'h034;
  localparam logic [CSR_ADDR_BITS-1:0] CSR_CNT_MESH    = 12'h038;
  localparam logic [CSR_ADDR_BITS-1:0] CSR_MESH_STATUS = 12'h03C;
  localparam logic [CSR_ADDR_BITS-1:0] CSR_DONE_INFO   = 12'h040;
  localparam logic [CSR_ADDR_BITS-1:0] CSR_EYE0_ROWS   = 12'h048;
  localparam logic [CSR_ADDR_BITS-1:0] CSR_EYE1_ROWS   = 12'h04C;
  localparam logic [CSR_ADDR_BITS-1:0] CSR_ISP0        = 12'h050;
  localparam logic [CSR_ADDR_BITS-1:0] CSR_ISP1        = 12'h054;
  localparam logic [CSR_ADDR_BITS-1:0] CSR_BUILD_MESH  = 12'h058;
  localparam logic [CSR_ADDR_BITS-1:0] CSR_BUILD_STRIP = 12'h05C;
  localparam logic [CSR_ADDR_BITS-1:0] CSR_CAM_BASE    = 12'h100;
  localparam logic [CSR_ADDR_BITS-1:0] CSR_NEAR        = 12'h200;
  localparam logic [CSR_ADDR_BITS-1:0] CSR_FAR         = 12'h204;
  localparam logic [CSR_ADDR_BITS-1:0] CSR_SIZE        = 12'h208;
  localparam logic [CSR_ADDR_BITS-1:0] CSR_BLEND_THR   = 12'h20C;
  localparam logic [CSR_ADDR_BITS-1:0] CSR_BG_THR      = 12'h210;
  localparam logic [CSR_ADDR_BITS-1:0] CSR_HOLE        = 12'h214;
  localparam logic [CSR_ADDR_BITS-1:0] CSR_ISP_FRAME   = 12'h218;
  localparam logic [CSR_ADDR_BITS-1:0] CSR_PLANE_BASE  = 12'h220;
  localparam logic [CSR_ADDR_BITS-1:0] CSR_OUT_SIZE    = 12'h2E0;
  localparam logic [CSR_ADDR_BITS-1:0] CSR_MESH        = 12'h2E4;
  localparam logic [CSR_ADDR_BITS-1:0] CSR_STRIP       = 12'h2E8;
  localparam logic [CSR_ADDR_BITS-1:0] CSR_POSE_BASE   = 12'h2EC;

  // Temporal filling registers
  localparam logic [CSR_ADDR_BITS-1:0] CSR_CNT_HIST_DROP   = 12'h060;
  localparam logic [CSR_ADDR_BITS-1:0] CSR_CNT_HIST_RD_ERR = 12'h064;
  localparam logic [CSR_ADDR_BITS-1:0] CSR_HIST_STATUS     = 12'h068;
  localparam logic [CSR_ADDR_BITS-1:0] CSR_TEMPORAL        = 12'h300;
  localparam logic [CSR_ADDR_BITS-1:0] CSR_HIST_THR        = 12'h304;
  localparam logic [CSR_ADDR_BITS-1:0] CSR_HIST_BASE       = 12'h310;
  localparam logic [CSR_ADDR_BITS-1:0] CSR_MOTION_R        = 12'h330;
  localparam logic [CSR_ADDR_BITS-1:0] CSR_MOTION_T        = 12'h354;

  localparam int CAM_STRIDE   = 'h40;
  localparam int PLANE_STRIDE = 'h10;
  localparam int POSE_STRIDE  = 'h8;
  localparam int HIST_STRIDE  = 'h10;
  localparam int TEMPORAL_AGE_LSB = 4;

  localparam logic [31:0] FDB_ID = 32'h4644_4230;

  localparam int CTRL_PUSH      = 0;
  localparam int CTRL_CLR_CNT   = 1;
  localparam int CTRL_DONE_POP  = 2;

  localparam int IRQ_FRAME_DONE = 0;
  localparam int IRQ_QUEUE_SPACE = 1;
  localparam int IRQ_ERROR      = 2;
  localparam int IRQ_POSE       = 3;
  localparam int IRQ_BITS       = 4;

  localparam int ERR_RD         = 0;
  localparam int ERR_WR         = 1;
  localparam int ERR_PUSH_FULL  = 2;
  localparam int ERR_PUSH_BAD   = 3;
  localparam int ERR_ISP_SHORT  = 4;
  localparam int ERR_POSE       = 5;
  localparam int ERR_BAND_DROP  = 6;
  localparam int ERR_WIN_DROP   = 7;
  localparam int ERR_MESH       = 8;
  localparam int ERR_BITS       = 9;

  localparam int JOB_QUEUE_DEPTH = 4;
  localparam int DONE_FIFO_DEPTH = 4;

  // ==========================================================================
  // Pipeline latencies
  // ==========================================================================
  localparam int MUL_LAT_WIDE   = 2;
  localparam int RECIP_LAT      = 8;
  localparam int PROJ_LAT       = 16;
  localparam int PROJ_ROW_SETUP = 16;
  localparam int PROJ_CELL_SETUP = 30;  // mesh seed to the cell's first pixel
  localparam int ZRING_LAT      = 2;   // ring read enable to code

endpackage
