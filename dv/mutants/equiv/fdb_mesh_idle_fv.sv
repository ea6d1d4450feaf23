// ============================================================================
// fdb_mesh_idle_fv.sv : mesh check idle read only when drained
// ============================================================================

module fdb_mesh_idle_fv
  import fdb_pkg::*;
  import fdb_mesh_pkg::*;
(
    input logic                      i_clk,
    input logic                      i_rst_n,
    input bank_t [              1:0] i_bank,
    input logic                      i_knot_valid,
    input logic  [AXI_DATA_BITS-1:0] i_knot_data,
    input logic  [              1:0] i_seed_ready
);

  // State codes of fdb_mesh, which the proof front end reads only as numbers
  localparam logic [2:0] CODE_IDLE = 3'd0;
  localparam logic [2:0] CODE_SETUP = 3'd1;
  localparam logic [2:0] CODE_END = 3'd5;

  // Outputs that no property reads
  /* verilator lint_off UNUSEDSIGNAL */
  logic   [KNOT_ROW_BITS-1:0] knot_free;
  logic   [              1:0] seed_valid;
  mitem_t [              1:0] seed;
  logic                       mesh_flag;
  logic                       mesh_flag_bank;
  logic                       pace;
  logic                       pace_bank;
  logic                       busy;
  /* verilator lint_on UNUSEDSIGNAL */

  fdb_fv_start u_start (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n)
  );

  fdb_mesh u_dut (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_bank          (i_bank),
      .i_knot_valid    (i_knot_valid),
      .i_knot_data     (i_knot_data),
      .o_knot_free     (knot_free),
      .o_seed_valid    (seed_valid),
      .i_seed_ready    (i_seed_ready),
      .o_seed          (seed),
      .o_mesh_flag     (mesh_flag),
      .o_mesh_flag_bank(mesh_flag_bank),
      .o_pace          (pace),
      .o_pace_bank     (pace_bank),
      .o_busy          (busy)
  );

  // ==========================================================================
  // Idle of the check, as written and as row m036 writes it
  // ==========================================================================
  logic [2:0] state;
  logic       idle_kept;
  logic       idle_mutant;

  assign state = 3'(u_dut.state_r);
  assign idle_kept = !(u_dut.u_check.s1_valid_r || (|u_dut.u_check.mul_valid_r)
                       || u_dut.u_check.s4_valid_r);
  assign idle_mutant = !(u_dut.u_check.s1_valid_r && (|u_dut.u_check.mul_valid_r)
                         || u_dut.u_check.s4_valid_r);

  // ==========================================================================
  // Assertions
  // ==========================================================================
  // The unit reads the check's idle in ST_END and, through o_busy, in
  // ST_IDLE. The first two properties are helpers of the induction.
  always_ff @(posedge i_clk) begin
    if (i_rst_n) begin
      a_state_legal : assert (state <= CODE_END);
      a_col_drained : assert (!(state inside {CODE_IDLE, CODE_SETUP, CODE_END}) || u_dut.col_idle);
      a_idle_equal : assert (!(state inside {CODE_IDLE, CODE_END}) || (idle_kept == idle_mutant));
    end
  end

endmodule
