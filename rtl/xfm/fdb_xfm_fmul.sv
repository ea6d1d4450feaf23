// ============================================================================
// fdb_xfm_fmul.sv : pipelined binary64 multiplier
// ============================================================================

module fdb_xfm_fmul
  import fdb_xfm_pkg::*;
(
    input  logic i_clk,
    input  fp_t  i_a,
    input  fp_t  i_b,
    output fp_t  o_p
);

  localparam int DIGIT     = 18;
  localparam int DIGITS    = 3;
  localparam int PP_BITS   = 2 * DIGIT;
  localparam int ROW_BITS  = DIGITS * DIGIT + DIGIT;
  localparam int PROD_BITS = 2 * FP_MANT_BITS;
  localparam int SUM_BITS  = PROD_BITS + 2;
  localparam int LO_BITS   = 52;
  localparam int HI_BITS   = SUM_BITS - LO_BITS;
  localparam int EXP_BITS  = 13;
  localparam int EXP_MAX   = (1 << FP_EXP_BITS) - 1;

  typedef logic signed [EXP_BITS-1:0] exp_t;

  // ==========================================================================
  // Stage 1: unpack and 18x18 partial products
  // ==========================================================================
  logic [DIGITS*DIGIT-1:0] mant_a;
  logic [DIGITS*DIGIT-1:0] mant_b;
  logic [     PP_BITS-1:0] pp_r    [DIGITS][DIGITS];
  logic                    sign1_r;
  logic                    zero1_r;
  exp_t                    exp1_r;

  assign mant_a = {1'b0, 1'b1, i_a[FP_FRAC_BITS-1:0]};
  assign mant_b = {1'b0, 1'b1, i_b[FP_FRAC_BITS-1:0]};

  always_ff @(posedge i_clk) begin
    for (int i = 0; i < DIGITS; i++) begin
      for (int j = 0; j < DIGITS; j++) begin
        pp_r[i][j] <= mant_a[i*DIGIT+:DIGIT] * mant_b[j*DIGIT+:DIGIT];
      end
    end
    sign1_r <= i_a[FP_BITS-1] ^ i_b[FP_BITS-1];
    zero1_r <= (i_a[FP_BITS-2-:FP_EXP_BITS] == '0) || (i_b[FP_BITS-2-:FP_EXP_BITS] == '0);
    exp1_r  <= exp_t'(i_a[FP_BITS-2-:FP_EXP_BITS]) + exp_t'(i_b[FP_BITS-2-:FP_EXP_BITS])
             - exp_t'(FP_BIAS);
  end

  // ==========================================================================
  // Stage 2: one row per digit of a
  // ==========================================================================
  // The outer partial products do not overlap, so each row is one add.
  logic [ROW_BITS-1:0] row_r   [DIGITS];
  logic                sign2_r;
  logic                zero2_r;
  exp_t                exp2_r;

  always_ff @(posedge i_clk) begin
    for (int i = 0; i < DIGITS; i++) begin
      row_r[i] <= {pp_r[i][2], pp_r[i][0]} + {ROW_BITS'(pp_r[i][1]) << DIGIT};
    end
    sign2_r <= sign1_r;
    zero2_r <= zero1_r;
    exp2_r  <= exp1_r;
  end

  // ==========================================================================
  // Stage 3: carry-save reduction of the rows
  // ==========================================================================
  logic [SUM_BITS-1:0] row0;
  logic [SUM_BITS-1:0] row1;
  logic [SUM_BITS-1:0] row2;
  logic [SUM_BITS-1:0] save_sum_r;
  logic [SUM_BITS-1:0] save_carry_r;
  logic                sign3_r;
  logic                zero3_r;
  exp_t                exp3_r;

  assign row0 = SUM_BITS'(row_r[0]);
  assign row1 = SUM_BITS'(row_r[1]) << DIGIT;
  assign row2 = SUM_BITS'(row_r[2]) << (2 * DIGIT);

  always_ff @(posedge i_clk) begin
    save_sum_r   <= row0 ^ row1 ^ row2;
    save_carry_r <= ((row0 & row1) | (row0 & row2) | (row1 & row2)) << 1;
    sign3_r      <= sign2_r;
    zero3_r      <= zero2_r;
    exp3_r       <= exp2_r;
  end

  // ==========================================================================
  // Stage 4: low half of the final add
  // ==========================================================================
  logic [  LO_BITS:0] lo4_r;
  logic [HI_BITS-1:0] hi_sum4_r;
  logic [HI_BITS-1:0] hi_carry4_r;
  logic               sign4_r;
  logic               zero4_r;
  exp_t               exp4_r;

  always_ff @(posedge i_clk) begin
    lo4_r <= (LO_BITS + 1)'(save_sum_r[LO_BITS-1:0]) + (LO_BITS + 1)'(save_carry_r[LO_BITS-1:0]);
    hi_sum4_r <= save_sum_r[SUM_BITS-1:LO_BITS];
    hi_carry4_r <= save_carry_r[SUM_BITS-1:LO_BITS];
    sign4_r <= sign3_r;
    zero4_r <= zero3_r;
    exp4_r <= exp3_r;
  end

  // ==========================================================================
  // Stage 5: high half of the final add
  // ==========================================================================
  logic [PROD_BITS-LO_BITS-1:0] hi;
  logic [        PROD_BITS-1:0] prod5_r;
  logic                         sign5_r;
  logic                         zero5_r;
  exp_t                         exp5_r;

  assign hi = (PROD_BITS - LO_BITS)'(hi_sum4_r + hi_carry4_r + HI_BITS'(lo4_r[LO_BITS]));

  always_ff @(posedge i_clk) begin
    prod5_r <= {hi, lo4_r[LO_BITS-1:0]};
    sign5_r <= sign4_r;
    zero5_r <= zero4_r;
    exp5_r  <= exp4_r;
  end

  // ==========================================================================
  // Stage 6: normalize and round to nearest even
  // ==========================================================================
  logic [FP_MANT_BITS-1:0] mant6;
  logic                    guard6;
  logic                    sticky6;
  logic [  FP_MANT_BITS:0] round6_r;
  logic                    sign6_r;
  logic                    zero6_r;
  exp_t                    exp6_r;

  always_comb begin
    if (prod5_r[PROD_BITS-1]) begin
      mant6   = prod5_r[PROD_BITS-1-:FP_MANT_BITS];
      guard6  = prod5_r[PROD_BITS-1-FP_MANT_BITS];
      sticky6 = |prod5_r[PROD_BITS-2-FP_MANT_BITS:0];
    end else begin
      mant6   = prod5_r[PROD_BITS-2-:FP_MANT_BITS];
      guard6  = prod5_r[PROD_BITS-2-FP_MANT_BITS];
      sticky6 = |prod5_r[PROD_BITS-3-FP_MANT_BITS:0];
    end
  end

  always_ff @(posedge i_clk) begin
    round6_r <= (FP_MANT_BITS + 1)'(mant6) + (FP_MANT_BITS + 1)'(guard6 && (sticky6 || mant6[0]));
    sign6_r  <= sign5_r;
    zero6_r  <= zero5_r;
    exp6_r   <= exp5_r + exp_t'(prod5_r[PROD_BITS-1]);
  end

  // ==========================================================================
  // Stage 7: exponent range and packing
  // ==========================================================================
  // Results below the normal range flush to zero and results above it
  // become infinity.
  exp_t exp7;
  fp_t  result_r;

  assign exp7 = exp6_r + exp_t'(round6_r[FP_MANT_BITS]);

  always_ff @(posedge i_clk) begin
    if (zero6_r || (exp7 <= 0)) begin
      result_r <= {sign6_r, 63'h0};
    end else if (exp7 >= exp_t'(EXP_MAX)) begin
      result_r <= {sign6_r, FP_EXP_BITS'(EXP_MAX), FP_FRAC_BITS'(0)};
    end else begin
      result_r <= {sign6_r, exp7[FP_EXP_BITS-1:0], round6_r[FP_FRAC_BITS-1:0]};
    end
  end

  assign o_p = result_r;

endmodule
