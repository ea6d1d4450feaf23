// ============================================================================
// fdb_xfm_fadd.sv : pipelined binary64 adder and subtractor
// ============================================================================

module fdb_xfm_fadd
  import fdb_xfm_pkg::*;
(
    input  logic i_clk,
    input  fp_t  i_a,
    input  fp_t  i_b,
    input  logic i_sub,
    output fp_t  o_s
);

  localparam int MAG_BITS = FP_BITS - 1;
  localparam int EXT_BITS = FP_MANT_BITS + 3;
  localparam int SUM_BITS = EXT_BITS + 1;
  localparam int PART_BITS = 19;
  localparam int SHIFT_BITS = 6;
  localparam int LZ_BITS = 6;
  localparam int EXP_BITS = 13;
  localparam int EXP_MAX = (1 << FP_EXP_BITS) - 1;
  localparam int ROUND_LOW_BITS = 27;
  localparam int ROUND_HIGH_BITS = FP_MANT_BITS - ROUND_LOW_BITS;
  localparam int ADD_STAGES = 9;

  typedef logic signed [EXP_BITS-1:0] exp_t;

  // ==========================================================================
  // Stage 1: order the operands by exponent
  // ==========================================================================
  // Subnormal operands read as zero. The operands are ordered here by
  // exponent alone, and the magnitude compare is registered in chunks. Stage
  // 2 swaps them back where equal exponents hide a larger b, because a 63-bit
  // compare driving the operand select misses the clock in the whole-block
  // synthesis.
  logic     [ FP_EXP_BITS-1:0] exp_a;
  logic     [ FP_EXP_BITS-1:0] exp_b;
  logic     [    MAG_BITS-1:0] mag_a;
  logic     [    MAG_BITS-1:0] mag_b;
  logic                        sign_a;
  logic                        sign_b;
  logic                        exp_a_big;
  logic     [ FP_EXP_BITS-1:0] diff_ab;
  logic     [ FP_EXP_BITS-1:0] diff_ba;

  logic                        sub1_r;
  logic                        sign_first1_r;
  logic                        sign_second1_r;
  logic                        exp_a_big1_r;
  logic     [ FP_EXP_BITS-1:0] exp1_r;
  logic     [FP_MANT_BITS-1:0] first1_r;
  logic     [FP_MANT_BITS-1:0] second1_r;
  logic     [ FP_EXP_BITS-1:0] diff1_r;
  mag_cmp_t                    compare1_r;

  assign exp_a = i_a[FP_BITS-2-:FP_EXP_BITS];
  assign exp_b = i_b[FP_BITS-2-:FP_EXP_BITS];
  assign mag_a = (exp_a == '0) ? '0 : i_a[MAG_BITS-1:0];
  assign mag_b = (exp_b == '0) ? '0 : i_b[MAG_BITS-1:0];
  assign sign_a = i_a[FP_BITS-1];
  assign sign_b = i_b[FP_BITS-1] ^ i_sub;
  assign exp_a_big = (exp_a >= exp_b);
  // Both differences come from kept adders. Written as two subtractions,
  // synthesis shared one subtractor behind the exponent compare's select.
  fdb_add #(
      .WIDTH(FP_EXP_BITS)
  ) u_diff_ab (
      .i_a  (exp_a),
      .i_b  (~exp_b),
      .i_cin(1'b1),
      .o_sum(diff_ab)
  );

  fdb_add #(
      .WIDTH(FP_EXP_BITS)
  ) u_diff_ba (
      .i_a  (exp_b),
      .i_b  (~exp_a),
      .i_cin(1'b1),
      .o_sum(diff_ba)
  );

  function automatic logic [FP_MANT_BITS-1:0] mantissa(input logic [MAG_BITS-1:0] mag);
    return {(mag[MAG_BITS-1-:FP_EXP_BITS] != '0), mag[FP_FRAC_BITS-1:0]};
  endfunction

  always_ff @(posedge i_clk) begin
    sub1_r       <= sign_a ^ sign_b;
    exp_a_big1_r <= exp_a_big;
    compare1_r   <= mag_compare(mag_a, mag_b);
    if (exp_a_big) begin
      sign_first1_r  <= sign_a;
      sign_second1_r <= sign_b;
      exp1_r         <= exp_a;
      diff1_r        <= diff_ab;
      first1_r       <= mantissa(mag_a);
      second1_r      <= mantissa(mag_b);
    end else begin
      sign_first1_r  <= sign_b;
      sign_second1_r <= sign_a;
      exp1_r         <= exp_b;
      diff1_r        <= diff_ba;
      first1_r       <= mantissa(mag_b);
      second1_r      <= mantissa(mag_a);
    end
  end

  // ==========================================================================
  // Stage 2: align the smaller operand
  // ==========================================================================
  // Three extra bits below the mantissa: guard, round and a sticky bit. A
  // subtraction registers the aligned operand inverted and adds one later.
  // A swap only follows equal exponents, so the swapped operand needs no
  // shift.
  logic                    a_big2;
  logic                    swap2;
  logic [  SHIFT_BITS-1:0] shift2;
  logic [  2*EXT_BITS-1:0] aligned2;
  logic [    SUM_BITS-1:0] small2;
  logic                    sign2_r;
  logic                    sub2_r;
  logic [ FP_EXP_BITS-1:0] exp2_r;
  logic [FP_MANT_BITS-1:0] big2_r;
  logic [    SUM_BITS-1:0] small2_r;

  assign a_big2 = mag_at_least(compare1_r);
  assign swap2 = exp_a_big1_r && !a_big2;
  assign shift2 = (diff1_r > FP_EXP_BITS'(EXT_BITS)) ? SHIFT_BITS'(EXT_BITS) : diff1_r[SHIFT_BITS-1:0];
  assign aligned2 = {second1_r, 3'b000, EXT_BITS'(0)} >> shift2;
  assign small2 = swap2 ? SUM_BITS'({first1_r, 3'b000})
                        : SUM_BITS'({aligned2[2*EXT_BITS-1:EXT_BITS+1], |aligned2[EXT_BITS:0]});

  always_ff @(posedge i_clk) begin
    small2_r <= small2 ^ {SUM_BITS{sub1_r}};
    sign2_r  <= swap2 ? sign_second1_r : sign_first1_r;
    sub2_r   <= sub1_r;
    exp2_r   <= exp1_r;
    big2_r   <= swap2 ? second1_r : first1_r;
  end

  // ==========================================================================
  // Stage 3: add or subtract
  // ==========================================================================
  // The sum is added in three parts of PART_BITS. The middle and high parts
  // are added for both carries in, and stage 4 picks them. Each carry in
  // enters as an extra low bit of both addends, so that every part is a
  // single two-operand adder.
  logic [   SUM_BITS-1:0] big3;
  logic [  PART_BITS+1:0] low_carry3;
  logic [    PART_BITS:0] mid_sum3;
  logic [  PART_BITS+1:0] mid_carry3;
  logic [    PART_BITS:0] high_carry3;
  logic [    PART_BITS:0] low3_r;
  logic [    PART_BITS:0] mid3_r      [2];
  logic [  PART_BITS-1:0] high3_r     [2];
  logic [    PART_BITS:0] mid3;
  logic [  PART_BITS-1:0] high3;
  logic [   SUM_BITS-1:0] sum3;
  logic                   sign3_r;
  logic                   sub3_r;
  logic [FP_EXP_BITS-1:0] exp3_r;

  assign big3 = SUM_BITS'({big2_r, 3'b000});

  assign low_carry3 = {1'b0, big3[0+:PART_BITS], 1'b1} + {1'b0, small2_r[0+:PART_BITS], sub2_r};
  assign mid_sum3 = {1'b0, big3[PART_BITS+:PART_BITS]} + {1'b0, small2_r[PART_BITS+:PART_BITS]};
  assign mid_carry3 = {1'b0, big3[PART_BITS+:PART_BITS], 1'b1}
                    + {1'b0, small2_r[PART_BITS+:PART_BITS], 1'b1};
  assign high_carry3 = {big3[2*PART_BITS+:PART_BITS], 1'b1}
                     + {small2_r[2*PART_BITS+:PART_BITS], 1'b1};

  always_ff @(posedge i_clk) begin
    low3_r <= (PART_BITS + 1)'(low_carry3 >> 1);
    mid3_r[0] <= mid_sum3;
    mid3_r[1] <= (PART_BITS + 1)'(mid_carry3 >> 1);
    high3_r[0] <= big3[2*PART_BITS+:PART_BITS] + small2_r[2*PART_BITS+:PART_BITS];
    high3_r[1] <= PART_BITS'(high_carry3 >> 1);
    sign3_r <= sign2_r;
    sub3_r <= sub2_r;
    exp3_r <= exp2_r;
  end

  assign mid3  = mid3_r[low3_r[PART_BITS]];
  assign high3 = high3_r[mid3[PART_BITS]];
  assign sum3  = {high3, mid3[PART_BITS-1:0], low3_r[PART_BITS-1:0]};

  // ==========================================================================
  // Stage 4: leading zero count
  // ==========================================================================
  logic [    LZ_BITS-1:0] lz4;
  logic [    LZ_BITS-1:0] lz4_r;
  logic [   SUM_BITS-1:0] sum4_r;
  logic                   sign4_r;
  logic                   sub4_r;
  logic [FP_EXP_BITS-1:0] exp4_r;

  always_comb begin
    lz4 = LZ_BITS'(SUM_BITS);
    for (int i = 0; i < SUM_BITS; i++) begin
      if (sum3[i]) begin
        lz4 = LZ_BITS'(SUM_BITS - 1 - i);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    lz4_r   <= lz4;
    sum4_r  <= sum3;
    sign4_r <= sign3_r;
    sub4_r  <= sub3_r;
    exp4_r  <= exp3_r;
  end

  // ==========================================================================
  // Stage 5: normalize
  // ==========================================================================
  // A carry out shifts right by one; otherwise the leading one moves up to
  // the hidden-bit position. Large left shifts only follow exact
  // cancellations, so no sticky information is lost.
  logic [EXT_BITS-1:0] norm5;
  logic [EXT_BITS-1:0] norm5_r;
  logic                zero5_r;
  logic                sign5_r;
  exp_t                exp5_r;

  always_comb begin
    if (sum4_r[SUM_BITS-1]) begin
      norm5 = {sum4_r[SUM_BITS-1:2], sum4_r[1] | sum4_r[0]};
    end else begin
      norm5 = EXT_BITS'(sum4_r << (lz4_r - 1'b1));
    end
  end

  always_ff @(posedge i_clk) begin
    norm5_r <= norm5;
    zero5_r <= (sum4_r == '0);
    sign5_r <= (sum4_r == '0) ? (sign4_r && !sub4_r) : sign4_r;
    exp5_r  <= exp_t'(exp4_r) + exp_t'(1) - exp_t'(lz4_r);
  end

  // ==========================================================================
  // Stage 6: round the low part
  // ==========================================================================
  // Rounding to nearest even is split over two stages at ROUND_LOW_BITS, and
  // the low part passes its carry to the high part.
  logic                       up6;
  logic [   ROUND_LOW_BITS:0] low6_r;
  logic [ROUND_HIGH_BITS-1:0] high6_r;
  logic                       zero6_r;
  logic                       sign6_r;
  exp_t                       exp6_r;

  assign up6 = norm5_r[2] && (norm5_r[1] || norm5_r[0] || norm5_r[3]);

  always_ff @(posedge i_clk) begin
    low6_r  <= (ROUND_LOW_BITS + 1)'(norm5_r[ROUND_LOW_BITS+2:3]) + (ROUND_LOW_BITS + 1)'(up6);
    high6_r <= norm5_r[EXT_BITS-1-:ROUND_HIGH_BITS];
    zero6_r <= zero5_r;
    sign6_r <= sign5_r;
    exp6_r  <= exp5_r;
  end

  // ==========================================================================
  // Stage 7: round the high part
  // ==========================================================================
  logic [FP_MANT_BITS:0] round7_r;
  logic                  zero7_r;
  logic                  sign7_r;
  exp_t                  exp7_r;

  always_ff @(posedge i_clk) begin
    round7_r <= {
      (ROUND_HIGH_BITS + 1)'(high6_r) + (ROUND_HIGH_BITS + 1)'(low6_r[ROUND_LOW_BITS]),
      low6_r[ROUND_LOW_BITS-1:0]
    };
    zero7_r <= zero6_r;
    sign7_r <= sign6_r;
    exp7_r <= exp6_r;
  end

  // ==========================================================================
  // Stage 8: exponent range
  // ==========================================================================
  exp_t                    exp8;
  logic [FP_FRAC_BITS-1:0] frac8_r;
  logic [ FP_EXP_BITS-1:0] exp8_r;
  logic                    sign8_r;
  logic                    flush8_r;
  logic                    inf8_r;

  assign exp8 = exp7_r + exp_t'(round7_r[FP_MANT_BITS]);

  always_ff @(posedge i_clk) begin
    frac8_r  <= round7_r[FP_FRAC_BITS-1:0];
    exp8_r   <= exp8[FP_EXP_BITS-1:0];
    sign8_r  <= sign7_r;
    flush8_r <= zero7_r || (exp8 <= 0);
    inf8_r   <= (exp8 >= exp_t'(EXP_MAX));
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

  assign o_s = result_r;

`ifndef SYNTHESIS
  initial begin
    assert (ADD_STAGES == EXEC_LAT)
    else $error("adder latency differs from EXEC_LAT");
    assert (3 * PART_BITS == SUM_BITS)
    else $error("adder parts do not cover the sum");
  end
`endif

endmodule
