// ============================================================================
// fdb_rev_q.sv : eye-frame inverse depth of a reverse-warped pixel
// ============================================================================

module fdb_rev_q
  import fdb_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input logic                                          i_valid,
    input code_t                                         i_code,
    input logic signed [       MAP_BITS-1:0]             i_w,
    input logic                                          i_sel,
    input logic        [STRIP_SLOT_BITS-1:0]             i_slot,
    input qconst_t     [    STRIP_SLOTS-1:0]             i_qc,
    input logic        [                1:0][G_BITS-1:0] i_g,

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
  localparam int MUL_LAT = 3;
  localparam int DEN_LO_BITS = DEN_BITS / 2;
  localparam int DEN_HI_BITS = DEN_BITS - DEN_LO_BITS;
  localparam int OPERAND_AT = 2;
  localparam int NW_AT = OPERAND_AT + MUL_LAT;
  localparam int RECIP_AT = OPERAND_AT + MUL_LAT + 3;
  localparam int BAD_WAIT = RECIP_AT - OPERAND_AT;
  localparam int PROD_AT = RECIP_AT + RECIP_LAT + MUL_LAT;
  localparam int NW_WAIT = RECIP_AT + RECIP_LAT - NW_AT;
  localparam int LAT = PROD_AT + 3;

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
  // Operands
  // ==========================================================================
  // The slot and the bank bit are copied once per constant before the
  // selects, so that no register drives the select of all 124 constant bits.
  // The multipliers then start from registers and not from the strip slots.
  (* keep *) logic [1:0][STRIP_SLOT_BITS-1:0] slot_r;
  (* keep *) logic sel_r;
  code_t code_r[OPERAND_AT];
  logic signed [MAP_BITS-1:0] w_r;
  logic signed [MAP_BITS-1:0] c1_r;
  logic signed [MAP_BITS-1:0] c0_r[MUL_LAT+1];
  logic signed [GD_BITS-1:0] gd_r;
  logic signed [WQ_BITS-1:0] wq_r;

  always_ff @(posedge i_clk) begin
    slot_r    <= {2{i_slot}};
    sel_r     <= i_sel;
    code_r[0] <= i_code;
    code_r[1] <= code_r[0];
    w_r       <= i_w;
    c1_r      <= i_qc[slot_r[0]].c1;
    c0_r[0]   <= i_qc[slot_r[1]].c0;
    gd_r      <= $signed(GD_BITS'(i_g[sel_r]) + (GD_BITS'(code_r[0]) << 8));
    wq_r      <= WQ_BITS'(w_r >>> 24);
  end

  // ==========================================================================
  // Denominator c0 + d * c1 and numerator (g + d * 2^8) * (W >>> 24)
  // ==========================================================================
  logic signed [DEN_BITS-1:0] den_prod;
  logic signed [ NW_BITS-1:0] nw;

  fdb_mul #(
      .A_BITS(MAP_BITS),
      .B_BITS(CODE_BITS),
      .P_BITS(DEN_BITS),
      .LAT   (MUL_LAT)
  ) u_den_mul (
      .i_clk(i_clk),
      .i_a  (c1_r),
      .i_b  ($signed({1'b0, code_r[OPERAND_AT-1]})),
      .o_p  (den_prod)
  );

  always_ff @(posedge i_clk) begin
    c0_r[1] <= c0_r[0];
    c0_r[2] <= c0_r[1];
    c0_r[3] <= c0_r[2];
  end

  fdb_mul #(
      .A_BITS(WQ_BITS),
      .B_BITS(GD_BITS),
      .P_BITS(NW_BITS),
      .LAT   (MUL_LAT)
  ) u_nw_mul (
      .i_clk(i_clk),
      .i_a  (wq_r),
      .i_b  (gd_r),
      .o_p  (nw)
  );

  // Denominator add in two halves, then its sign and range
  logic        [    DEN_LO_BITS:0] den_lo_r;
  logic        [  DEN_HI_BITS-1:0] den_hi_a_r;
  logic        [  DEN_HI_BITS-1:0] den_hi_b_r;
  logic signed [     DEN_BITS-1:0] den_c0;
  logic        [  DEN_HI_BITS-1:0] den_hi;
  logic signed [     DEN_BITS-1:0] den_sum_r;
  logic        [RECIP_IN_BITS-1:0] den_r;
  logic                            den_bad_r;
  logic                            den_low;
  logic                            den_high;
  logic                            wq_bad_r   [BAD_WAIT];
  logic        [    DEN_LO_BITS:0] den_lo;

  assign den_c0 = DEN_BITS'(c0_r[MUL_LAT]);

  fdb_add #(
      .WIDTH(DEN_LO_BITS + 1)
  ) u_add_den_lo (
      .i_a  ((DEN_LO_BITS + 1)'(den_prod[DEN_LO_BITS-1:0])),
      .i_b  ((DEN_LO_BITS + 1)'(den_c0[DEN_LO_BITS-1:0])),
      .i_cin(1'b0),
      .o_sum(den_lo)
  );

  fdb_add #(
      .WIDTH(DEN_HI_BITS)
  ) u_add_den_hi (
      .i_a  (den_hi_a_r),
      .i_b  (den_hi_b_r),
      .i_cin(den_lo_r[DEN_LO_BITS]),
      .o_sum(den_hi)
  );

  assign den_low  = den_sum_r <= 0;
  assign den_high = den_sum_r > $signed(DEN_BITS'({RECIP_IN_BITS{1'b1}}));

  always_ff @(posedge i_clk) begin
    den_lo_r <= den_lo;
    den_hi_a_r <= den_prod[DEN_BITS-1:DEN_LO_BITS];
    den_hi_b_r <= den_c0[DEN_BITS-1:DEN_LO_BITS];
    den_sum_r <= {den_hi, den_lo_r[DEN_LO_BITS-1:0]};
    den_bad_r <= den_low || den_high;
    den_r <= den_low ? RECIP_IN_BITS'(1) : RECIP_IN_BITS'(den_sum_r);
    wq_bad_r[0] <= (wq_r <= 0);
    for (int stage = 1; stage < BAD_WAIT; stage++) begin
      wq_bad_r[stage] <= wq_bad_r[stage-1];
    end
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
      .i_valid(valid_r[RECIP_AT]),
      .i_x    (den_r),
      .o_valid(recip_valid),
      .o_r    (rd),
      .o_p    (pd)
  );

  // Numerator and hole flags wait for the reciprocal
  logic signed [NW_BITS-1:0] nw_r [    NW_WAIT];
  logic                      bad_r[1:RECIP_LAT];

  always_ff @(posedge i_clk) begin
    nw_r[0] <= nw;
    for (int stage = 1; stage < NW_WAIT; stage++) begin
      nw_r[stage] <= nw_r[stage-1];
    end
    bad_r[1] <= den_bad_r || wq_bad_r[BAD_WAIT-1];
    for (int stage = 2; stage <= RECIP_LAT; stage++) begin
      bad_r[stage] <= bad_r[stage-1];
    end
  end

  // ==========================================================================
  // Product, rounding and shift by 10 + pd
  // ==========================================================================
  logic signed [PROD_BITS-1:0] prod;
  logic        [  PD_BITS-1:0] pd_r  [MUL_LAT];
  logic                        bad2_r[MUL_LAT];

  fdb_mul #(
      .A_BITS(NW_BITS),
      .B_BITS(RD_BITS),
      .P_BITS(PROD_BITS),
      .LAT   (MUL_LAT)
  ) u_q_mul (
      .i_clk(i_clk),
      .i_a  (nw_r[NW_WAIT-1]),
      .i_b  ($signed({1'b0, rd})),
      .o_p  (prod)
  );

  always_ff @(posedge i_clk) begin
    pd_r[0]   <= pd;
    bad2_r[0] <= bad_r[RECIP_LAT];
    for (int stage = 1; stage < MUL_LAT; stage++) begin
      pd_r[stage]   <= pd_r[stage-1];
      bad2_r[stage] <= bad2_r[stage-1];
    end
  end

  // Rounding to nearest, half up, is taken as ((P >> (9 + pd)) + 1) >> 1, so
  // that the add runs on the short shifted value.
  logic [PROD_BITS-1:0] coarse_r;
  logic [          2:0] fine_r;
  logic [  SH_BITS-1:0] shift;
  logic                 bad3_r;

  assign shift = SH_BITS'(9) + pd_r[MUL_LAT-1];

  always_ff @(posedge i_clk) begin
    coarse_r <= PROD_BITS'(prod) >> {shift[SH_BITS-1:3], 3'b000};
    fine_r   <= shift[2:0];
    bad3_r   <= bad2_r[MUL_LAT-1];
  end

  // Remaining shift
  logic [PROD_BITS-1:0] halved;
  logic [QDEPTH_BITS:0] half_r;
  logic                 over_r;
  logic                 bad4_r;

  assign halved = coarse_r >> fine_r;

  always_ff @(posedge i_clk) begin
    half_r <= halved[QDEPTH_BITS:0];
    over_r <= |halved[PROD_BITS-1:QDEPTH_BITS+1];
    bad4_r <= bad3_r;
  end

  // Round and saturate
  logic    [QDEPTH_BITS+1:0] rounded;
  qdepth_t                   q_r;
  logic                      hole_r;

  assign rounded = ((QDEPTH_BITS + 2)'(half_r) + 1'b1) >> 1;

  always_ff @(posedge i_clk) begin
    q_r    <= (over_r || rounded[QDEPTH_BITS]) ? '1 : rounded[QDEPTH_BITS-1:0];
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
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    recip_valid == valid_r[RECIP_AT+RECIP_LAT])
  else $error("reciprocal out of step with the pipeline");
  a_prod_sign :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (valid_r[PROD_AT] && !bad2_r[MUL_LAT-1]) |-> (prod >= 0))
  else $error("negative inverse depth product");
`endif

endmodule
