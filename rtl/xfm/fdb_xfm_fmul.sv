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

  localparam int MANT_OP   = FP_MANT_BITS + 1;
  localparam int PROD_BITS = 2 * FP_MANT_BITS;
  localparam int MUL_LAT   = 5;
  localparam int EXP_BITS  = 13;
  localparam int EXP_MAX   = (1 << FP_EXP_BITS) - 1;

  typedef logic signed [EXP_BITS-1:0] exp_t;

  // ==========================================================================
  // Stages 1 to 5: mantissa product
  // ==========================================================================
  logic [PROD_BITS-1:0] prod5;

  fdb_mul #(
      .A_BITS(MANT_OP),
      .B_BITS(MANT_OP),
      .P_BITS(PROD_BITS),
      .LAT   (MUL_LAT)
  ) u_mant_mul (
      .i_clk(i_clk),
      .i_a  ({2'b01, i_a[FP_FRAC_BITS-1:0]}),
      .i_b  ({2'b01, i_b[FP_FRAC_BITS-1:0]}),
      .o_p  (prod5)
  );

  // ==========================================================================
  // Sign, zero and exponent alongside
  // ==========================================================================
  logic sign_r[MUL_LAT];
  logic zero_r[MUL_LAT];
  exp_t exp_r [MUL_LAT];
  logic sign5;
  logic zero5;
  exp_t exp5;

  always_ff @(posedge i_clk) begin
    sign_r[0] <= i_a[FP_BITS-1] ^ i_b[FP_BITS-1];
    zero_r[0] <= (i_a[FP_BITS-2-:FP_EXP_BITS] == '0) || (i_b[FP_BITS-2-:FP_EXP_BITS] == '0);
    exp_r[0]  <= exp_t'(i_a[FP_BITS-2-:FP_EXP_BITS]) + exp_t'(i_b[FP_BITS-2-:FP_EXP_BITS])
               - exp_t'(FP_BIAS);
    for (int s = 1; s < MUL_LAT; s++) begin
      sign_r[s] <= sign_r[s-1];
      zero_r[s] <= zero_r[s-1];
      exp_r[s]  <= exp_r[s-1];
    end
  end

  assign sign5 = sign_r[MUL_LAT-1];
  assign zero5 = zero_r[MUL_LAT-1];
  assign exp5  = exp_r[MUL_LAT-1];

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
    if (prod5[PROD_BITS-1]) begin
      mant6   = prod5[PROD_BITS-1-:FP_MANT_BITS];
      guard6  = prod5[PROD_BITS-1-FP_MANT_BITS];
      sticky6 = |prod5[PROD_BITS-2-FP_MANT_BITS:0];
    end else begin
      mant6   = prod5[PROD_BITS-2-:FP_MANT_BITS];
      guard6  = prod5[PROD_BITS-2-FP_MANT_BITS];
      sticky6 = |prod5[PROD_BITS-3-FP_MANT_BITS:0];
    end
  end

  always_ff @(posedge i_clk) begin
    round6_r <= (FP_MANT_BITS + 1)'(mant6) + (FP_MANT_BITS + 1)'(guard6 && (sticky6 || mant6[0]));
    sign6_r  <= sign5;
    zero6_r  <= zero5;
    exp6_r   <= exp5 + exp_t'(prod5[PROD_BITS-1]);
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
