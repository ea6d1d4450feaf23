// ============================================================================
// fdb_mul.sv : pipelined signed multiplier
// ============================================================================

module fdb_mul #(
  parameter int A_BITS = 18,
  parameter int B_BITS = 18,
  parameter int P_BITS = A_BITS + B_BITS,
  parameter int LAT = (A_BITS > 18 || B_BITS > 18) ? 2 : 1
) (
  input  logic                     i_clk,
  input  logic signed [A_BITS-1:0] i_a,
  input  logic signed [B_BITS-1:0] i_b,
  output logic signed [P_BITS-1:0] o_p
);

  // Stage one forms the partial products of B split into 17-bit unsigned
  // digits and a signed top digit. The last stage sums them. Extra stages of
  // latency are plain registers after the sum.

  localparam int DIGIT     = 17;
  localparam int N_DIGITS  = (B_BITS + DIGIT - 1) / DIGIT;
  localparam int PP_BITS   = A_BITS + DIGIT + 1;
  localparam int FULL_BITS = A_BITS + B_BITS;

  logic signed [N_DIGITS*DIGIT:0] b_ext;
  logic signed [PP_BITS-1:0]      pp_r [N_DIGITS];
  logic signed [FULL_BITS-1:0]    sum;
  logic signed [P_BITS-1:0]       pipe_r [LAT];

  assign b_ext = (N_DIGITS * DIGIT + 1)'(i_b);

  // ==========================================================================
  // Partial products
  // ==========================================================================
  always_ff @(posedge i_clk) begin
    for (int k = 0; k < N_DIGITS; k++) begin
      if (k == N_DIGITS - 1) begin
        pp_r[k] <= PP_BITS'(i_a * $signed(b_ext[k*DIGIT +: DIGIT+1]));
      end else begin
        pp_r[k] <= PP_BITS'(i_a * $signed({1'b0, b_ext[k*DIGIT +: DIGIT]}));
      end
    end
  end

  // ==========================================================================
  // Sum and output pipeline
  // ==========================================================================
  always_comb begin
    sum = '0;
    for (int k = 0; k < N_DIGITS; k++) begin
      sum = sum + (FULL_BITS'(pp_r[k]) <<< (k * DIGIT));
    end
  end

  generate
    if (LAT == 1) begin : g_one
      always_comb pipe_r[0] = P_BITS'(sum);
    end else begin : g_multi
      always_ff @(posedge i_clk) begin
        pipe_r[0] <= P_BITS'(sum);
        for (int s = 1; s < LAT - 1; s++) begin
          pipe_r[s] <= pipe_r[s-1];
        end
      end
    end
  endgenerate

  assign o_p = pipe_r[(LAT > 1) ? LAT - 2 : 0];

  // ==========================================================================
  // Assertions
  // ==========================================================================
`ifndef SYNTHESIS
  initial begin
    assert (LAT >= 1) else $error("LAT must be at least 1");
    assert (!(A_BITS > 18 || B_BITS > 18) || LAT >= 2)
    else $error("a multiplier wider than 18 bits needs two stages");
  end
`endif

endmodule
