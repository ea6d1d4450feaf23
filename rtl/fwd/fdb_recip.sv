// ============================================================================
// fdb_recip.sv : seed table and Newton-Raphson reciprocal
// ============================================================================

module fdb_recip
  import fdb_pkg::*;
#(
    parameter int COPIES = 1
) (
    input  logic                                     i_clk,
    input  logic                                     i_rst_n,
    input  logic                                     i_valid,
    input  logic [RECIP_IN_BITS-1:0]                 i_x,
    output logic                                     o_valid,
    output logic [       COPIES-1:0][RECIP_BITS-1:0] o_r,
    output logic [              5:0]                 o_p
);

  localparam int MANT_BITS = RECIP_BITS;
  localparam int SEED_COUNT = 1 << RECIP_IDX_BITS;
  localparam int T_BITS = MANT_BITS + RECIP_SEED_BITS + 2;
  localparam int E_BITS = 32;
  localparam int R_BITS = RECIP_SEED_BITS + E_BITS + 2;
  localparam int STAGES = 8;

  typedef logic [SEED_COUNT-1:0][RECIP_SEED_BITS-1:0] seed_table_t;

  // ==========================================================================
  // Seed table
  // ==========================================================================
  // SEED[i] = floor(2^27 / (2049 + 2i) + 1/2), evaluated at elaboration.
  function automatic seed_table_t build_seed_table();
    seed_table_t table_value;
    longint      den;
    for (int i = 0; i < SEED_COUNT; i++) begin
      den            = 64'd2049 + 64'(2 * i);
      table_value[i] = RECIP_SEED_BITS'(((64'd1 << 28) + den) / (2 * den));
    end
    return table_value;
  endfunction

  localparam seed_table_t SEED = build_seed_table();

  function automatic logic [5:0] leading_one(input logic [RECIP_IN_BITS-1:0] value);
    logic [5:0] index;
    index = '0;
    for (int b = 0; b < RECIP_IN_BITS; b++) begin
      if (value[b]) begin
        index = 6'(b);
      end
    end
    return index;
  endfunction

  localparam int T_LAT = 2;
  localparam int R_LAT = 2;
  localparam int E_AT = 2 + T_LAT + 1;

  logic        [         STAGES-1:0] valid_r;
  logic        [                5:0] p_r        [1:STAGES];
  logic        [      MANT_BITS-1:0] mant_r;
  logic        [      MANT_BITS-1:0] mant_idx_r;
  logic        [RECIP_SEED_BITS-1:0] seed_r     [  2:E_AT];
  // The low bits of the normalized input and of the final product are
  // dropped by the format.
  /* verilator lint_off UNUSEDSIGNAL */
  logic        [  RECIP_IN_BITS-1:0] shifted;
  logic signed [         T_BITS-1:0] t_full;
  logic        [         E_BITS-1:0] e_r;
  logic signed [         R_BITS-1:0] r_full;
  /* verilator lint_on UNUSEDSIGNAL */

  // ==========================================================================
  // Valid pipeline
  // ==========================================================================
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= '0;
    end else begin
      valid_r <= {valid_r[STAGES-2:0], i_valid};
    end
  end

  // ==========================================================================
  // Normalize and seed
  // ==========================================================================
  // The leading one and the shift share a stage, which leaves a stage for the
  // output registers.
  logic [5:0] lead;

  assign lead    = leading_one(i_x);
  assign shifted = i_x << (6'(RECIP_IN_BITS - 1) - lead);

  always_ff @(posedge i_clk) begin
    p_r[1]     <= lead;
    mant_r     <= shifted[RECIP_IN_BITS-1-:MANT_BITS];
    mant_idx_r <= mant_r;
    seed_r[2]  <= SEED[mant_r[MANT_BITS-2-:RECIP_IDX_BITS]];
    for (int s = 2; s <= STAGES; s++) begin
      p_r[s] <= p_r[s-1];
    end
    for (int s = 3; s <= E_AT; s++) begin
      seed_r[s] <= seed_r[s-1];
    end
  end

  // ==========================================================================
  // Newton-Raphson step
  // ==========================================================================
  fdb_mul #(
      .A_BITS(RECIP_SEED_BITS + 1),
      .B_BITS(MANT_BITS + 1),
      .P_BITS(T_BITS),
      .LAT   (T_LAT)
  ) u_mul_t (
      .i_clk(i_clk),
      .i_a  ({1'b0, seed_r[2]}),
      .i_b  ({1'b0, mant_idx_r}),
      .o_p  (t_full)
  );

  always_ff @(posedge i_clk) begin
    e_r <= (E_BITS'(1) << 31) - E_BITS'(t_full >>> 16);
  end

  fdb_mul #(
      .A_BITS(RECIP_SEED_BITS + 1),
      .B_BITS(E_BITS + 1),
      .P_BITS(R_BITS),
      .LAT   (R_LAT)
  ) u_mul_r (
      .i_clk(i_clk),
      .i_a  ({1'b0, seed_r[E_AT]}),
      .i_b  ({1'b0, e_r}),
      .o_p  (r_full)
  );

  // The result leaves from one register per reader, kept apart in synthesis,
  // because each reader Booth-encodes it and the select fan-out of one
  // shared register missed the clock.
  (* keep *) logic [COPIES-1:0][RECIP_BITS-1:0] r_r;

  always_ff @(posedge i_clk) begin
    for (int k = 0; k < COPIES; k++) begin
      r_r[k] <= r_full[16+:RECIP_BITS];
    end
  end

  assign o_valid = valid_r[STAGES-1];
  assign o_r     = r_r;
  assign o_p     = p_r[STAGES];

  // ==========================================================================
  // Assertions
  // ==========================================================================
`ifndef SYNTHESIS
  initial begin
    assert (STAGES == RECIP_LAT)
    else $error("pipeline depth differs from RECIP_LAT");
    assert (E_AT + R_LAT + 1 == STAGES)
    else $error("product stages do not fill the pipeline");
    assert (SEED[0] == 16'd65504 && SEED[SEED_COUNT-1] == 16'd32776)
    else $error("seed table end points wrong");
  end

  a_input_nonzero :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_valid |-> (i_x != '0))
  else $error("reciprocal of zero");
  a_result_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    valid_r[STAGES-2] |-> (r_full[R_BITS-1:16+RECIP_BITS] == '0))
  else $error("reciprocal mantissa overflow");
`endif

endmodule
