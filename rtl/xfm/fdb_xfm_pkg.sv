// ============================================================================
// fdb_xfm_pkg.sv : transform generator microcode formats
// ============================================================================

package fdb_xfm_pkg;

  import fdb_pkg::*;

  // ==========================================================================
  // Datapath
  // ==========================================================================
  localparam int FP_BITS = 64;
  localparam int FP_EXP_BITS = 11;
  localparam int FP_FRAC_BITS = 52;
  localparam int FP_MANT_BITS = FP_FRAC_BITS + 1;
  localparam int FP_BIAS = 1023;

  typedef logic [FP_BITS-1:0] fp_t;

  localparam int CMP_CHUNK_BITS = 16;
  localparam int CMP_CHUNKS = 4;

  typedef struct packed {
    logic [CMP_CHUNKS-1:0] greater;
    logic [CMP_CHUNKS-1:0] equal;
  } mag_cmp_t;

  // Every unit delivers its result EXEC_LAT cycles after its operands
  // are registered, so results retire in issue order. A dependent
  // instruction can issue ISSUE_LAT cycles after its producer.
  localparam int EXEC_LAT = 9;
  localparam int ISSUE_LAT = EXEC_LAT + 3;

  localparam int NUM_REGS = 256;
  localparam int REG_BITS = $clog2(NUM_REGS);
  localparam int SRC_BITS = REG_BITS + 1;
  localparam int DST_BITS = REG_BITS + 1;
  localparam int PC_BITS = 13;

  // ==========================================================================
  // Microcode word
  // ==========================================================================
  typedef enum logic [3:0] {
    XOP_END     = 4'd0,
    XOP_FMUL    = 4'd1,
    XOP_FADD    = 4'd2,
    XOP_FSUB    = 4'd3,
    XOP_FMAX    = 4'd4,
    XOP_RCPS    = 4'd5,
    XOP_RSQS    = 4'd6,
    XOP_SEL     = 4'd7,
    XOP_STORE   = 4'd8,
    XOP_PUBLISH = 4'd9
  } xop_e;

  typedef enum logic [1:0] {
    COND_POS  = 2'd0,
    COND_NZ   = 2'd1,
    COND_ZERO = 2'd2,
    COND_NPOS = 2'd3
  } cond_e;

  typedef enum logic [2:0] {
    FMT_RHA28 = 3'd0,
    FMT_RHA44 = 3'd1,
    FMT_RHA8  = 3'd2,
    FMT_RHA10 = 3'd3,
    FMT_CEIL  = 3'd4,
    FMT_SIGN  = 3'd5,
    FMT_RHA40 = 3'd6
  } fmt_e;

  typedef struct packed {
    xop_e                op;
    cond_e               cond;
    fmt_e                fmt;
    logic [DST_BITS-1:0] dst;
    logic [SRC_BITS-1:0] src_a;
    logic [SRC_BITS-1:0] src_b;
  } uinstr_t;

  // ==========================================================================
  // Operand sources
  // ==========================================================================
  // Codes below NUM_REGS name a register. Above it, bit 7 selects a job
  // field, else a constant.
  localparam int SRC_JOB_BIT = 7;
  localparam int SRC_IDX_BITS = 7;

  localparam int CONST_ZERO = 0;
  localparam int CONST_ONE = 1;
  localparam int CONST_HALF = 2;
  localparam int CONST_1P5 = 3;
  localparam int CONST_MQ16 = 4;
  localparam int CONST_MROT = 5;
  localparam int CONST_MTRANS = 6;
  localparam int CONST_MINT = 7;
  localparam int CONST_DMAX = 8;
  localparam int CONST_LEVEL = 9;
  localparam int CONST_BIG = 10;

  // Job fields: camera c at c*16 (fx fy cx cy, rot 0..8, trans 0..2). The
  // pose words of the strip being formed follow at JOB_POSE + 16r, in the
  // same places as those of camera r.
  localparam int JOB_ROT = 4;
  localparam int JOB_TRANS = 13;
  localparam int JOB_NEAR = 64;
  localparam int JOB_FAR = 65;
  localparam int JOB_WIDTH = 66;
  localparam int JOB_HEIGHT = 67;
  localparam int JOB_POSE = 96;

  // ==========================================================================
  // Store targets
  // ==========================================================================
  // A store names {class, index, entry}. Map entries are row-major.
  localparam int TGT_INDEX_BITS = 2;
  localparam int TGT_ENTRY_BITS = 4;

  typedef enum logic [2:0] {
    TGT_FWD_H0 = 3'd0,
    TGT_FWD_H1 = 3'd1,
    TGT_REV_H0 = 3'd2,
    TGT_REV_H1 = 3'd3,
    TGT_QC     = 3'd4,
    TGT_G      = 3'd5,
    TGT_WEIGHT = 3'd6,
    TGT_MISC   = 3'd7
  } tgt_e;

  localparam int MISC_DIR = 0;
  localparam int MISC_BOUND = 1;

  // Slot fields of a strip store
  typedef enum logic [2:0] {
    FIELD_FWD_H0,
    FIELD_FWD_H1,
    FIELD_REV_H0,
    FIELD_REV_H1,
    FIELD_QC0,
    FIELD_QC1
  } strip_field_e;

  localparam int BOUND_MAX = 65535;
  localparam int G_MAX = (1 << G_BITS) - 1;

  // ==========================================================================
  // Constant table
  // ==========================================================================
  function automatic fp_t depth_step(input int bits);
    case (bits)
      8:       return 64'h3f70_1010_1010_1010;
      9:       return 64'h3f60_0804_0201_0080;
      10:      return 64'h3f50_0401_0040_1004;
      11:      return 64'h3f40_0200_4008_0100;
      default: return 64'h3f30_0100_1001_0010;
    endcase
  endfunction

  function automatic fp_t const_value(input logic [SRC_IDX_BITS-1:0] index);
    fp_t depth_max;
    depth_max = {
      1'b0,
      FP_EXP_BITS'(FP_BIAS + DEPTH_BITS - 1),
      FP_FRAC_BITS'(((1 << (DEPTH_BITS - 1)) - 1)) << (FP_FRAC_BITS - DEPTH_BITS + 1)
    };
    case (int'(index))
      CONST_ZERO:   return '0;
      CONST_ONE:    return 64'h3ff0_0000_0000_0000;
      CONST_HALF:   return 64'h3fe0_0000_0000_0000;
      CONST_1P5:    return 64'h3ff8_0000_0000_0000;
      CONST_MQ16:   return 64'h4230_0000_0000_0000;
      CONST_MROT:   return 64'h4150_0000_8000_0000;
      CONST_MTRANS: return 64'h41f0_0000_8000_0000;
      CONST_MINT:   return 64'h4330_0000_0000_0000;
      CONST_DMAX:   return depth_max;
      CONST_LEVEL:  return depth_step(DEPTH_BITS);
      CONST_BIG:    return 64'h4130_0000_0000_0000;
      default:      return '0;
    endcase
  endfunction

  // ==========================================================================
  // Job field as a biased double
  // ==========================================================================
  // The raw register sits in the low mantissa bits under a fixed exponent,
  // so one subtraction of the matching CONST_M* value gives the exact value.
  function automatic fp_t job_value(input logic [31:0] raw, input logic [SRC_IDX_BITS-1:0] index);
    if (index[6] && !index[5]) begin
      case (int'(index))
        JOB_NEAR, JOB_FAR: return {12'h423, 20'h0, raw};
        default:           return {12'h433, 20'h0, raw};
      endcase
    end
    if (index[3:0] < 4'(JOB_ROT)) begin
      return {12'h423, 20'h0, raw};
    end else if (index[3:0] >= 4'(JOB_TRANS)) begin
      return {12'h41f, 20'h0, ~raw[31], raw[30:0]};
    end
    return {12'h415, 20'h0, ~raw[31], raw[30:0]};
  endfunction

  // ==========================================================================
  // Saturation of a converted table value
  // ==========================================================================
  function automatic logic [MAP_BITS-1:0] clamp(input logic signed [MAP_BITS-1:0] value,
                                                input int unsigned high);
    if (value < 0) begin
      return '0;
    end else if (value > MAP_BITS'(high)) begin
      return MAP_BITS'(high);
    end
    return value;
  endfunction

  // ==========================================================================
  // Magnitude compare in registered chunks
  // ==========================================================================
  function automatic mag_cmp_t mag_compare(input logic [FP_BITS-2:0] mag_a,
                                           input logic [FP_BITS-2:0] mag_b);
    logic [CMP_CHUNKS*CMP_CHUNK_BITS-1:0] wide_a;
    logic [CMP_CHUNKS*CMP_CHUNK_BITS-1:0] wide_b;
    logic [CMP_CHUNK_BITS-1:0] chunk_a;
    logic [CMP_CHUNK_BITS-1:0] chunk_b;
    mag_cmp_t cmp;
    wide_a = (CMP_CHUNKS * CMP_CHUNK_BITS)'(mag_a);
    wide_b = (CMP_CHUNKS * CMP_CHUNK_BITS)'(mag_b);
    for (int c = 0; c < CMP_CHUNKS; c++) begin
      chunk_a        = wide_a[c*CMP_CHUNK_BITS+:CMP_CHUNK_BITS];
      chunk_b        = wide_b[c*CMP_CHUNK_BITS+:CMP_CHUNK_BITS];
      cmp.greater[c] = (chunk_a > chunk_b);
      cmp.equal[c]   = (chunk_a == chunk_b);
    end
    return cmp;
  endfunction

  // True when a >= b
  function automatic logic mag_at_least(input mag_cmp_t cmp);
    logic at_least;
    at_least = 1'b1;
    for (int c = 0; c < CMP_CHUNKS; c++) begin
      at_least = cmp.greater[c] || (cmp.equal[c] && at_least);
    end
    return at_least;
  endfunction

endpackage
