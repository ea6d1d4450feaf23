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
  localparam int MUL_LAT   = 6;
  localparam int EXP_BITS  = 13;
  localparam int EXP_MAX   = (1 << FP_EXP_BITS) - 1;

  // The product is formed three bits wider than it can be, so that the final
  // carry-propagate add splits into four chunks of 28 bits. Three chunks of
  // 36 bits missed the clock by 52 ps.
  localparam int WIDE_BITS = PROD_BITS + 3;

  // Synthesis builds an increment as one ripple chain, which is too slow for
  // 52 bits. Chunks of 13 bits ripple in parallel and each takes its carry
  // from an AND of the bits below it.
  localparam int INC_CHUNK  = 13;
  localparam int INC_CHUNKS = FP_FRAC_BITS / INC_CHUNK;

  typedef logic signed [EXP_BITS-1:0] exp_t;

  function automatic logic [FP_FRAC_BITS-1:0] increment(input logic [FP_FRAC_BITS-1:0] value);
    logic [FP_FRAC_BITS-1:0] result;
    logic                    carry;
    carry = 1'b1;
    for (int c = 0; c < INC_CHUNKS; c++) begin
      result[c*INC_CHUNK+:INC_CHUNK] = value[c*INC_CHUNK+:INC_CHUNK] + INC_CHUNK'(carry);
      carry = carry && (&value[c*INC_CHUNK+:INC_CHUNK]);
    end
    return result;
  endfunction

  // ==========================================================================
  // Stages 1 to 6: mantissa product
  // ==========================================================================
  // The bits above PROD_BITS are always zero.
  /* verilator lint_off UNUSEDSIGNAL */
  logic [WIDE_BITS-1:0] wide6;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [PROD_BITS-1:0] prod6;

  fdb_mul #(
      .A_BITS(MANT_OP),
      .B_BITS(MANT_OP),
      .P_BITS(WIDE_BITS),
      .LAT   (MUL_LAT)
  ) u_mant_mul (
      .i_clk(i_clk),
      .i_a  ({2'b01, i_a[FP_FRAC_BITS-1:0]}),
      .i_b  ({2'b01, i_b[FP_FRAC_BITS-1:0]}),
      .o_p  (wide6)
  );

  assign prod6 = wide6[PROD_BITS-1:0];

  // ==========================================================================
  // Sign, zero and exponent alongside
  // ==========================================================================
  logic sign_r[MUL_LAT];
  logic zero_r[MUL_LAT];
  exp_t exp_r [MUL_LAT];
  logic sign6;
  logic zero6;
  exp_t exp6;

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

  assign sign6 = sign_r[MUL_LAT-1];
  assign zero6 = zero_r[MUL_LAT-1];
  assign exp6  = exp_r[MUL_LAT-1];

  // ==========================================================================
  // Stage 7: normalize
  // ==========================================================================
  logic                    high7;
  logic [FP_FRAC_BITS-1:0] frac7;
  logic                    guard7;
  logic                    sticky7;
  exp_t                    exp7;

  logic [FP_FRAC_BITS-1:0] frac7_r;
  logic                    guard7_r;
  logic                    sticky7_r;
  logic                    sign7_r;
  logic                    zero7_r;
  exp_t                    exp7_r;

  assign high7 = prod6[PROD_BITS-1];
  assign exp7  = exp6 + exp_t'(high7);

  always_comb begin
    if (high7) begin
      frac7   = prod6[PROD_BITS-2-:FP_FRAC_BITS];
      guard7  = prod6[PROD_BITS-1-FP_MANT_BITS];
      sticky7 = |prod6[PROD_BITS-2-FP_MANT_BITS:0];
    end else begin
      frac7   = prod6[PROD_BITS-3-:FP_FRAC_BITS];
      guard7  = prod6[PROD_BITS-2-FP_MANT_BITS];
      sticky7 = |prod6[PROD_BITS-3-FP_MANT_BITS:0];
    end
  end

  always_ff @(posedge i_clk) begin
    frac7_r   <= frac7;
    guard7_r  <= guard7;
    sticky7_r <= sticky7;
    sign7_r   <= sign6;
    zero7_r   <= zero6;
    exp7_r    <= exp7;
  end

  // ==========================================================================
  // Stage 8: round and exponent range
  // ==========================================================================
  // The exponent range is checked on the unrounded exponent for both
  // outcomes of the rounding, whose carry out is known from an all-ones
  // fraction without waiting for the increment. Results below the normal
  // range flush to zero and results above it become infinity.
  logic                    up8;
  logic                    carry8;
  logic [FP_FRAC_BITS-1:0] frac_up8;
  logic [ FP_EXP_BITS-1:0] exp_carry8;

  logic [FP_FRAC_BITS-1:0] frac8_r;
  logic [ FP_EXP_BITS-1:0] exp8_r;
  logic                    sign8_r;
  logic                    flush8_r;
  logic                    inf8_r;

  assign up8        = guard7_r && (sticky7_r || frac7_r[0]);
  assign carry8     = up8 && (&frac7_r);
  assign frac_up8   = increment(frac7_r);
  assign exp_carry8 = exp7_r[FP_EXP_BITS-1:0] + 1'b1;

  always_ff @(posedge i_clk) begin
    frac8_r  <= up8 ? frac_up8 : frac7_r;
    exp8_r   <= carry8 ? exp_carry8 : exp7_r[FP_EXP_BITS-1:0];
    sign8_r  <= sign7_r;
    flush8_r <= zero7_r || (carry8 ? (exp7_r < 0) : (exp7_r <= 0));
    inf8_r   <= carry8 ? (exp7_r >= exp_t'(EXP_MAX - 1)) : (exp7_r >= exp_t'(EXP_MAX));
  end

  // ==========================================================================
  // Stage 9: packing
  // ==========================================================================
  fp_t result_r;

  always_ff @(posedge i_clk) begin
    if (flush8_r) begin
      result_r <= {sign8_r, 63'h0};
    end else if (inf8_r) begin
      result_r <= {sign8_r, FP_EXP_BITS'(EXP_MAX), FP_FRAC_BITS'(0)};
    end else begin
      result_r <= {sign8_r, exp8_r, frac8_r};
    end
  end

  assign o_p = result_r;

`ifndef SYNTHESIS
  initial begin
    assert (MUL_LAT + 3 == EXEC_LAT)
    else $error("multiplier latency differs from EXEC_LAT");
    assert (INC_CHUNKS * INC_CHUNK == FP_FRAC_BITS)
    else $error("increment chunks do not cover the fraction");
  end
`endif

endmodule
