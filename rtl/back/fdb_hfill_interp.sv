// ============================================================================
// fdb_hfill_interp.sv : background-biased interpolation of a narrow hole
// ============================================================================

module fdb_hfill_interp
  import fdb_pkg::*;
  import fdb_back_pkg::*;
#(
    parameter int NCH = 1
) (
    input  logic                                                       i_clk,
    input  logic                                                       i_rst_n,
    input  logic                                                       i_valid,
    input  logic    [FILL_CANDS-1:0]                                   i_present,
    input  logic    [FILL_CANDS-1:0][FILL_DIST_BITS-1:0]               i_dist,
    input  qdepth_t [FILL_CANDS-1:0]                                   i_q,
    input  logic    [FILL_CANDS-1:0][           NCH-1:0][PIX_BITS-1:0] i_val,
    input  qdepth_t                                                    i_bg_thr,
    output logic    [       NCH-1:0][      PIX_BITS-1:0]               o_val,
    output qdepth_t                                                    o_qmin
);

  localparam int PROD_BITS = FILL_WEIGHT_BITS + PIX_BITS;
  localparam int NUM_BITS = PROD_BITS + 2;
  localparam int MUL_BITS = NUM_BITS + FILL_RS_BITS + 2;
  localparam int LIM_BITS = QDEPTH_BITS + 1;
  localparam int QPIPE = FILL_INTERP_LAT - 2;

  typedef logic [FILL_CANDS-1:0][NCH-1:0][PIX_BITS-1:0] vals_t;

  // Weight of a candidate at distance 1 to 4, round(256 / d)
  function automatic logic [FILL_WEIGHT_BITS-1:0] dist_weight(
      input logic [FILL_DIST_BITS-1:0] distance);
    case (distance)
      3'd1:    return 9'd256;
      3'd2:    return 9'd128;
      3'd3:    return 9'd85;
      default: return 9'd64;
    endcase
  endfunction

  // ==========================================================================
  // Stage 1 and 2: nearest-background depth
  // ==========================================================================
  logic    [FILL_CANDS-1:0]                     s1_present_r;
  logic    [FILL_CANDS-1:0][FILL_DIST_BITS-1:0] s1_dist_r;
  qdepth_t [FILL_CANDS-1:0]                     s1_q_r;
  vals_t                                        s1_val_r;
  qdepth_t [           1:0]                     s1_min_r;
  logic    [           1:0]                     s1_any_r;

  function automatic qdepth_t min_of(input logic present_a, input qdepth_t a, input logic present_b,
                                     input qdepth_t b);
    if (!present_b) begin
      return a;
    end
    if (!present_a) begin
      return b;
    end
    return (a < b) ? a : b;
  endfunction

  always_ff @(posedge i_clk) begin
    s1_present_r <= i_present;
    s1_dist_r    <= i_dist;
    s1_q_r       <= i_q;
    s1_val_r     <= i_val;
    s1_min_r[0]  <= min_of(i_present[0], i_q[0], i_present[1], i_q[1]);
    s1_min_r[1]  <= min_of(i_present[2], i_q[2], i_present[3], i_q[3]);
    s1_any_r[0]  <= i_present[0] || i_present[1];
    s1_any_r[1]  <= i_present[2] || i_present[3];
  end

  logic    [FILL_CANDS-1:0]                     s2_present_r;
  logic    [FILL_CANDS-1:0][FILL_DIST_BITS-1:0] s2_dist_r;
  qdepth_t [FILL_CANDS-1:0]                     s2_q_r;
  vals_t                                        s2_val_r;
  qdepth_t                                      s2_qmin_r;

  always_ff @(posedge i_clk) begin
    s2_present_r <= s1_present_r;
    s2_dist_r    <= s1_dist_r;
    s2_q_r       <= s1_q_r;
    s2_val_r     <= s1_val_r;
    s2_qmin_r    <= min_of(s1_any_r[0], s1_min_r[0], s1_any_r[1], s1_min_r[1]);
  end

  // ==========================================================================
  // Stage 3 and 4: background test
  // ==========================================================================
  logic    [FILL_CANDS-1:0]                     s3_present_r;
  logic    [FILL_CANDS-1:0][FILL_DIST_BITS-1:0] s3_dist_r;
  qdepth_t [FILL_CANDS-1:0]                     s3_q_r;
  vals_t                                        s3_val_r;
  logic    [  LIM_BITS-1:0]                     s3_limit_r;

  always_ff @(posedge i_clk) begin
    s3_present_r <= s2_present_r;
    s3_dist_r    <= s2_dist_r;
    s3_q_r       <= s2_q_r;
    s3_val_r     <= s2_val_r;
    s3_limit_r   <= LIM_BITS'(s2_qmin_r) + LIM_BITS'(i_bg_thr);
  end

  logic  [FILL_CANDS-1:0]                     s4_keep_r;
  logic  [FILL_CANDS-1:0][FILL_DIST_BITS-1:0] s4_dist_r;
  vals_t                                      s4_val_r;

  always_ff @(posedge i_clk) begin
    for (int k = 0; k < FILL_CANDS; k++) begin
      s4_keep_r[k] <= s3_present_r[k] && (LIM_BITS'(s3_q_r[k]) <= s3_limit_r);
    end
    s4_dist_r <= s3_dist_r;
    s4_val_r  <= s3_val_r;
  end

  // ==========================================================================
  // Stage 5 to 7: weighted sums and reciprocal of the weight sum
  // ==========================================================================
  logic [   FILL_CANDS-1:0][NCH-1:0][PROD_BITS-1:0] s5_prod_r;
  logic [FILL_SUM_BITS-1:0]                         s5_sum_r;

  always_ff @(posedge i_clk) begin
    logic [FILL_SUM_BITS-1:0] sum;
    sum = '0;
    for (int k = 0; k < FILL_CANDS; k++) begin
      logic [FILL_WEIGHT_BITS-1:0] weight;
      weight = s4_keep_r[k] ? dist_weight(s4_dist_r[k]) : '0;
      sum    = sum + FILL_SUM_BITS'(weight);
      for (int c = 0; c < NCH; c++) begin
        s5_prod_r[k][c] <= weight * s4_val_r[k][c];
      end
    end
    s5_sum_r <= sum;
  end

  logic [             1:0][NCH-1:0][NUM_BITS-1:0] s6_pair_r;
  logic [FILL_RS_BITS-1:0]                        s6_recip;

  always_ff @(posedge i_clk) begin
    for (int c = 0; c < NCH; c++) begin
      s6_pair_r[0][c] <= NUM_BITS'(s5_prod_r[0][c]) + NUM_BITS'(s5_prod_r[1][c]);
      s6_pair_r[1][c] <= NUM_BITS'(s5_prod_r[2][c]) + NUM_BITS'(s5_prod_r[3][c]);
    end
  end

  fdb_hfill_rs u_rs (
      .i_clk  (i_clk),
      .i_sum  (s5_sum_r),
      .o_recip(s6_recip)
  );

  logic [         NCH-1:0][NUM_BITS-1:0] s7_num_r;
  logic [FILL_RS_BITS-1:0]               s7_recip_r;

  always_ff @(posedge i_clk) begin
    for (int c = 0; c < NCH; c++) begin
      s7_num_r[c] <= s6_pair_r[0][c] + s6_pair_r[1][c];
    end
    s7_recip_r <= s6_recip;
  end

  // ==========================================================================
  // Stage 8 to 10: normalization
  // ==========================================================================
  for (genvar c = 0; c < NCH; c++) begin : g_norm
    logic signed [MUL_BITS-1:0] product;
    logic        [MUL_BITS-1:0] rounded;

    fdb_mul #(
        .A_BITS(NUM_BITS + 1),
        .B_BITS(FILL_RS_BITS + 1),
        .P_BITS(MUL_BITS)
    ) u_mul (
        .i_clk(i_clk),
        .i_a  ($signed({1'b0, s7_num_r[c]})),
        .i_b  ($signed({1'b0, s7_recip_r})),
        .o_p  (product)
    );

    assign rounded = MUL_BITS'(product) + MUL_BITS'(1 << (FILL_RS_SHIFT - 1));

    always_ff @(posedge i_clk) begin
      o_val[c] <= PIX_BITS'(rounded >> FILL_RS_SHIFT);
    end
  end

  qdepth_t qmin_pipe_r[QPIPE];

  always_ff @(posedge i_clk) begin
    qmin_pipe_r[0] <= s2_qmin_r;
    for (int s = 1; s < QPIPE; s++) begin
      qmin_pipe_r[s] <= qmin_pipe_r[s-1];
    end
  end

  assign o_qmin = qmin_pipe_r[QPIPE-1];

  // ==========================================================================
  // Assertions
  // ==========================================================================
`ifndef SYNTHESIS
  // Valid pipeline for the checks only, the datapath carries no valid
  logic [4:0] check_valid_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      check_valid_r <= '0;
    end else begin
      check_valid_r <= {check_valid_r[3:0], i_valid};
    end
  end

  a_sum_in_table :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (check_valid_r[4] && (s5_sum_r != '0)) |=> (s6_recip != '0))
  else $error("weight sum missing from the reciprocal table");
`endif

endmodule
