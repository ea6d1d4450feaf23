// ============================================================================
// fdb_xfm_aux.sv : seeds, magnitude maximum and selection
// ============================================================================

module fdb_xfm_aux
  import fdb_xfm_pkg::*;
  import fdb_xfm_rom_pkg::*;
(
    input  logic  i_clk,
    input  xop_e  i_op,
    input  cond_e i_cond,
    input  fp_t   i_a,
    input  fp_t   i_b,
    output fp_t   o_value
);

  localparam int MAG_BITS = FP_BITS - 1;
  localparam int EXP_BITS = 13;
  localparam int SEED_BITS = RCP_SEED_BITS;
  localparam int SEED_POS = FP_FRAC_BITS - SEED_BITS;
  localparam int PAD = EXEC_LAT - 2;

  typedef logic signed [EXP_BITS-1:0] exp_t;

  logic [FP_EXP_BITS-1:0] exp_a;
  logic [   MAG_BITS-1:0] mag_a;
  logic [   MAG_BITS-1:0] mag_b;
  logic                   zero_a;

  assign exp_a  = i_a[FP_BITS-2-:FP_EXP_BITS];
  assign zero_a = (exp_a == '0);
  assign mag_a  = zero_a ? '0 : i_a[MAG_BITS-1:0];
  assign mag_b  = (i_b[FP_BITS-2-:FP_EXP_BITS] == '0) ? '0 : i_b[MAG_BITS-1:0];

  // ==========================================================================
  // Reciprocal seed
  // ==========================================================================
  // y0 = R[i] * 2^(-9-E), i the top seven fraction bits. R lies in
  // 257..510, so the table holds R - 256 as the top fraction bits.
  logic [SEED_BITS-1:0] rcp_mant;
  fp_t                  rcp_seed;

  assign rcp_mant = rcp_seed_value(i_a[FP_FRAC_BITS-1-:RCP_INDEX_BITS]);
  assign rcp_seed = {i_a[FP_BITS-1], FP_EXP_BITS'(11'd2045 - exp_a), rcp_mant, SEED_POS'(0)};

  // ==========================================================================
  // Reciprocal square root seed
  // ==========================================================================
  // y0 = S[par][k] * 2^(-9-h) with E = 2h + par, k the top six fraction bits.
  exp_t                 rsq_exp;
  exp_t                 rsq_half;
  logic [SEED_BITS-1:0] rsq_mant;
  fp_t                  rsq_seed;

  assign rsq_exp  = exp_t'(exp_a) - exp_t'(FP_BIAS);
  assign rsq_half = rsq_exp >>> 1;
  assign rsq_mant = rsq_seed_value({rsq_exp[0], i_a[FP_FRAC_BITS-1-:RSQ_INDEX_BITS-1]});
  assign rsq_seed = {1'b0, FP_EXP_BITS'(exp_t'(FP_BIAS - 1) - rsq_half), rsq_mant, SEED_POS'(0)};

  // ==========================================================================
  // Stage 1: seeds, select and partial compares
  // ==========================================================================
  // SEL passes b when the test of a holds, else +0. The magnitude compare of
  // MAX is registered in chunks and finished in stage 2, because a 63-bit
  // compare behind the shared operand registers misses the clock in the
  // whole-block synthesis.
  fp_t                     value1;
  logic                    pass;

  fp_t                     value1_r;
  logic                    max1_r;
  logic     [MAG_BITS-1:0] mag_a1_r;
  logic     [MAG_BITS-1:0] mag_b1_r;
  mag_cmp_t                compare1_r;

  always_comb begin
    case (i_cond)
      COND_POS:  pass = !zero_a && !i_a[FP_BITS-1];
      COND_NZ:   pass = !zero_a;
      COND_ZERO: pass = zero_a;
      default:   pass = zero_a || i_a[FP_BITS-1];
    endcase
    case (i_op)
      XOP_RCPS: value1 = rcp_seed;
      XOP_RSQS: value1 = rsq_seed;
      default:  value1 = pass ? i_b : '0;
    endcase
  end

  always_ff @(posedge i_clk) begin
    value1_r   <= value1;
    max1_r     <= !(i_op inside {XOP_RCPS, XOP_RSQS, XOP_SEL});
    mag_a1_r   <= mag_a;
    mag_b1_r   <= mag_b;
    compare1_r <= mag_compare(mag_a, mag_b);
  end

  // ==========================================================================
  // Stage 2: finish the compare and select
  // ==========================================================================
  logic a_max2;
  fp_t  value2;

  assign a_max2 = mag_at_least(compare1_r);
  assign value2 = max1_r ? {1'b0, a_max2 ? mag_a1_r : mag_b1_r} : value1_r;

  // ==========================================================================
  // Delay to the common latency
  // ==========================================================================
  fp_t value_pipe_r[PAD+1];

  always_ff @(posedge i_clk) begin
    value_pipe_r[0] <= value2;
    for (int i = 1; i <= PAD; i++) begin
      value_pipe_r[i] <= value_pipe_r[i-1];
    end
  end

  assign o_value = value_pipe_r[PAD];

endmodule
