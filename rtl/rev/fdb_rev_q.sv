// ============================================================================
// fdb_rev_q.sv : eye-frame inverse depth of a reverse-warped pixel
// ============================================================================

module fdb_rev_q
  import fdb_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input logic                       i_valid,
    input code_t                      i_code,
    input logic signed [MAP_BITS-1:0] i_w,
    input qconst_t                    i_qc,
    input logic        [  G_BITS-1:0] i_g,

    output logic    o_valid,
    output logic    o_hole,
    output qdepth_t o_q
);

  localparam int CODE_BITS = DEPTH_BITS + 1;
  localparam int DEN_BITS = MAP_BITS + CODE_BITS;
  localparam int WQ_BITS = MAP_BITS - 24;
  localparam int GD_BITS = G_BITS + 2;
  localparam int NW_BITS = WQ_BITS + GD_BITS;
  localparam int RD_BITS = RECIP_BITS + 1;
  localparam int PROD_BITS = NW_BITS + RD_BITS;
  localparam int PD_BITS = 6;
  localparam int SH_BITS = 6;
  localparam int LAT = 17;

  // ==========================================================================
  // Control pipeline
  // ==========================================================================
  logic [LAT:1] valid_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= '0;
    end else begin
      valid_r <= {valid_r[LAT-1:1], i_valid};
    end
  end

  // ==========================================================================
  // Denominator c0 + d * c1 and numerator (g + d * 2^8) * (W >>> 24)
  // ==========================================================================
  logic signed [DEN_BITS-1:0] den_prod;
  logic signed [MAP_BITS-1:0] c0_r[2];
  logic signed [GD_BITS-1:0] gd_r;
  logic signed [WQ_BITS-1:0] wq_r;
  logic signed [NW_BITS-1:0] nw;

  fdb_mul #(
      .A_BITS(MAP_BITS),
      .B_BITS(CODE_BITS),
      .P_BITS(DEN_BITS)
  ) u_den_mul (
      .i_clk(i_clk),
      .i_a  (i_qc.c1),
      .i_b  ($signed({1'b0, i_code})),
      .o_p  (den_prod)
  );

  always_ff @(posedge i_clk) begin
    c0_r[0] <= i_qc.c0;
    c0_r[1] <= c0_r[0];
    gd_r    <= $signed(GD_BITS'(i_g) + (GD_BITS'(i_code) << 8));
    wq_r    <= WQ_BITS'(i_w >>> 24);
  end

  fdb_mul #(
      .A_BITS(WQ_BITS),
      .B_BITS(GD_BITS),
      .P_BITS(NW_BITS)
  ) u_nw_mul (
      .i_clk(i_clk),
      .i_a  (wq_r),
      .i_b  (gd_r),
      .o_p  (nw)
  );

  // Stages 3 and 4: denominator, then its sign and range
  logic signed [     DEN_BITS-1:0] den_sum_r;
  logic        [RECIP_IN_BITS-1:0] den_r;
  logic                            den_bad_r;
  logic                            den_low;
  logic                            den_high;
  logic                            wq_bad_r  [3];

  assign den_low  = den_sum_r <= 0;
  assign den_high = den_sum_r > $signed(DEN_BITS'({RECIP_IN_BITS{1'b1}}));

  always_ff @(posedge i_clk) begin
    den_sum_r   <= den_prod + DEN_BITS'(c0_r[1]);
    den_bad_r   <= den_low || den_high;
    den_r       <= den_low ? RECIP_IN_BITS'(1) : RECIP_IN_BITS'(den_sum_r);
    wq_bad_r[0] <= (wq_r <= 0);
    wq_bad_r[1] <= wq_bad_r[0];
    wq_bad_r[2] <= wq_bad_r[1];
  end

  // ==========================================================================
  // Reciprocal of the denominator
  // ==========================================================================
  logic [RECIP_BITS-1:0] rd;
  logic [   PD_BITS-1:0] pd;
  logic                  recip_valid;

  fdb_recip u_recip (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(valid_r[4]),
      .i_x    (den_r),
      .o_valid(recip_valid),
      .o_r    (rd),
      .o_p    (pd)
  );

  // Numerator and hole flags wait for the reciprocal
  localparam int WAIT = RECIP_LAT + 1;

  logic signed [NW_BITS-1:0] nw_r [    WAIT];
  logic                      bad_r[1:WAIT-1];

  always_ff @(posedge i_clk) begin
    nw_r[0] <= nw;
    for (int stage = 1; stage < WAIT; stage++) begin
      nw_r[stage] <= nw_r[stage-1];
    end
    bad_r[1] <= den_bad_r || wq_bad_r[2];
    for (int stage = 2; stage < WAIT; stage++) begin
      bad_r[stage] <= bad_r[stage-1];
    end
  end

  // ==========================================================================
  // Product, rounding and shift by 10 + pd
  // ==========================================================================
  logic signed [PROD_BITS-1:0] prod;
  logic        [  PD_BITS-1:0] pd_r  [2];
  logic                        bad2_r[2];

  fdb_mul #(
      .A_BITS(NW_BITS),
      .B_BITS(RD_BITS),
      .P_BITS(PROD_BITS)
  ) u_q_mul (
      .i_clk(i_clk),
      .i_a  (nw_r[WAIT-1]),
      .i_b  ($signed({1'b0, rd})),
      .o_p  (prod)
  );

  always_ff @(posedge i_clk) begin
    pd_r[0]   <= pd;
    pd_r[1]   <= pd_r[0];
    bad2_r[0] <= bad_r[WAIT-1];
    bad2_r[1] <= bad2_r[0];
  end

  // Rounding constant 2^(9 + pd)
  logic [PROD_BITS-1:0] rounded_r;
  logic [  SH_BITS-1:0] shift_r;
  logic                 bad3_r;

  always_ff @(posedge i_clk) begin
    rounded_r <= PROD_BITS'(prod) + (PROD_BITS'(1) << (9 + pd_r[1]));
    shift_r   <= SH_BITS'(10) + pd_r[1];
    bad3_r    <= bad2_r[1];
  end

  // Shift by multiples of eight
  logic [PROD_BITS-1:0] coarse_r;
  logic [          2:0] fine_r;
  logic                 bad4_r;

  always_ff @(posedge i_clk) begin
    coarse_r <= rounded_r >> {shift_r[SH_BITS-1:3], 3'b000};
    fine_r   <= shift_r[2:0];
    bad4_r   <= bad3_r;
  end

  // Remaining shift and saturation
  logic    [PROD_BITS-1:0] shifted;
  qdepth_t                 q_r;
  logic                    hole_r;

  assign shifted = coarse_r >> fine_r;

  always_ff @(posedge i_clk) begin
    q_r    <= (|shifted[PROD_BITS-1:QDEPTH_BITS]) ? '1 : shifted[QDEPTH_BITS-1:0];
    hole_r <= bad4_r;
  end

  assign o_valid = valid_r[LAT];
  assign o_hole  = hole_r;
  assign o_q     = q_r;

  // ==========================================================================
  // Assertions
  // ==========================================================================
`ifndef SYNTHESIS
  initial begin
    assert (LAT == fdb_rev_pkg::REV_Q_LAT)
    else $error("inverse depth latency differs from the package");
  end

  a_recip_align :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) recip_valid == valid_r[4+RECIP_LAT])
  else $error("reciprocal out of step with the pipeline");
  a_prod_sign :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (valid_r[LAT-3] && !bad2_r[1]) |-> (prod >= 0))
  else $error("negative inverse depth product");
`endif

endmodule
