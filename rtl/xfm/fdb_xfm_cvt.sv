// ============================================================================
// fdb_xfm_cvt.sv : binary64 to table integer conversion
// ============================================================================

module fdb_xfm_cvt
  import fdb_pkg::*;
  import fdb_xfm_pkg::*;
(
    input  logic                       i_clk,
    input  fp_t                        i_a,
    input  fmt_e                       i_fmt,
    output logic signed [MAP_BITS-1:0] o_value,
    output logic                       o_negative
);

  localparam int EXP_BITS = 13;
  localparam int SHIFT_BITS = 6;
  localparam int INT_BITS = MAP_BITS + 1;
  localparam int TOP_EXP = MAP_BITS - 2;
  localparam int PAD = EXEC_LAT - 5;

  typedef logic signed [EXP_BITS-1:0] exp_t;

  // ==========================================================================
  // Stage 1: scale and classify
  // ==========================================================================
  // The value is scaled by 2^F before rounding. E is the exponent of the
  // scaled value. E above TOP_EXP saturates and E below -1 rounds to zero
  // or, for a ceiling, to one.
  exp_t                    scale;
  exp_t                    exp1;
  logic [FP_MANT_BITS-1:0] mant1_r;
  logic [  SHIFT_BITS-1:0] shift1_r;
  logic                    sign1_r;
  logic                    zero1_r;
  logic                    huge1_r;
  logic                    tiny1_r;
  logic                    ceil1_r;
  logic                    negative1_r;

  always_comb begin
    case (i_fmt)
      FMT_RHA28: scale = exp_t'(MAP_XY_FRAC);
      FMT_RHA44: scale = exp_t'(MAP_W_FRAC);
      FMT_RHA40: scale = exp_t'(MAP_H1_XY_FRAC);
      FMT_RHA8:  scale = exp_t'(G_FRAC);
      FMT_RHA10: scale = exp_t'(10);
      default:   scale = '0;
    endcase
    exp1 = exp_t'(i_a[FP_BITS-2-:FP_EXP_BITS]) - exp_t'(FP_BIAS) + scale;
  end

  always_ff @(posedge i_clk) begin
    mant1_r     <= {1'b1, i_a[FP_FRAC_BITS-1:0]};
    shift1_r    <= SHIFT_BITS'(exp_t'(FP_FRAC_BITS - 1) - exp1);
    sign1_r     <= i_a[FP_BITS-1];
    zero1_r     <= (i_a[FP_BITS-2-:FP_EXP_BITS] == '0);
    huge1_r     <= (exp1 > exp_t'(TOP_EXP));
    tiny1_r     <= (exp1 < exp_t'(-1));
    ceil1_r     <= (i_fmt == FMT_CEIL);
    negative1_r <= i_a[FP_BITS-1] && (i_a[FP_BITS-2-:FP_EXP_BITS] != '0);
  end

  // ==========================================================================
  // Stage 2: shift to integer and half bit, collect sticky
  // ==========================================================================
  logic [FP_MANT_BITS-1:0] below2;
  logic [    INT_BITS-1:0] twice2_r;
  logic                    sticky2_r;
  logic                    sign2_r;
  logic                    huge2_r;
  logic                    ceil2_r;
  logic                    negative2_r;

  assign below2 = mant1_r & ~({FP_MANT_BITS{1'b1}} << shift1_r);

  always_ff @(posedge i_clk) begin
    if (zero1_r || tiny1_r || huge1_r) begin
      twice2_r  <= '0;
      sticky2_r <= !zero1_r && tiny1_r;
    end else begin
      twice2_r  <= INT_BITS'(mant1_r >> shift1_r);
      sticky2_r <= (below2 != '0);
    end
    sign2_r     <= sign1_r && !zero1_r;
    huge2_r     <= huge1_r && !zero1_r;
    ceil2_r     <= ceil1_r;
    negative2_r <= negative1_r;
  end

  // ==========================================================================
  // Stage 3: round the magnitude
  // ==========================================================================
  // Half away from zero adds the half bit. A ceiling adds one for any
  // positive fraction and truncates a negative value.
  logic [INT_BITS-1:0] rounded3;
  logic [INT_BITS-1:0] magnitude3_r;
  logic                sign3_r;
  logic                huge3_r;
  logic                negative3_r;
  logic                round_up3;

  assign round_up3 = ceil2_r ? (!sign2_r && (twice2_r[0] || sticky2_r)) : twice2_r[0];

  // The round and the negate go through the prefix adder, because a plain
  // increment or minus of this width was built as a ripple chain in the
  // whole-block netlist.
  fdb_add #(
      .WIDTH(INT_BITS)
  ) u_add_round (
      .i_a  (twice2_r >> 1),
      .i_b  ('0),
      .i_cin(round_up3),
      .o_sum(rounded3)
  );

  always_ff @(posedge i_clk) begin
    magnitude3_r <= rounded3;
    sign3_r      <= sign2_r;
    huge3_r      <= huge2_r;
    negative3_r  <= negative2_r;
  end

  // ==========================================================================
  // Stage 4: negate and compare with the limit
  // ==========================================================================
  localparam logic [INT_BITS-1:0] LIMIT = INT_BITS'(1) << (MAP_BITS - 1);

  logic [MAP_BITS-1:0] negated4;
  logic [MAP_BITS-1:0] magnitude4_r;
  logic [MAP_BITS-1:0] negated4_r;
  logic                saturate4_r;
  logic                sign4_r;
  logic                negative4_r;

  fdb_add #(
      .WIDTH(MAP_BITS)
  ) u_add_negate (
      .i_a  (~magnitude3_r[MAP_BITS-1:0]),
      .i_b  ('0),
      .i_cin(1'b1),
      .o_sum(negated4)
  );

  always_ff @(posedge i_clk) begin
    magnitude4_r <= MAP_BITS'(magnitude3_r);
    negated4_r   <= negated4;
    saturate4_r  <= huge3_r || (sign3_r ? (magnitude3_r > LIMIT) : (magnitude3_r >= LIMIT));
    sign4_r      <= sign3_r;
    negative4_r  <= negative3_r;
  end

  // ==========================================================================
  // Stage 5: sign and saturation
  // ==========================================================================
  logic signed [MAP_BITS-1:0] value5_r;
  logic                       negative5_r;

  always_ff @(posedge i_clk) begin
    case ({
      sign4_r, saturate4_r
    })
      2'b11:   value5_r <= {1'b1, {(MAP_BITS - 1) {1'b0}}};
      2'b10:   value5_r <= negated4_r;
      2'b01:   value5_r <= {1'b0, {(MAP_BITS - 1) {1'b1}}};
      default: value5_r <= magnitude4_r;
    endcase
    negative5_r <= negative4_r;
  end

  // ==========================================================================
  // Delay to the common latency
  // ==========================================================================
  logic signed [MAP_BITS-1:0] value_pipe_r   [PAD];
  logic                       negative_pipe_r[PAD];

  always_ff @(posedge i_clk) begin
    value_pipe_r[0]    <= value5_r;
    negative_pipe_r[0] <= negative5_r;
    for (int i = 1; i < PAD; i++) begin
      value_pipe_r[i]    <= value_pipe_r[i-1];
      negative_pipe_r[i] <= negative_pipe_r[i-1];
    end
  end

  assign o_value    = value_pipe_r[PAD-1];
  assign o_negative = negative_pipe_r[PAD-1];

endmodule
