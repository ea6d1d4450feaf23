// ============================================================================
// fdb_ctrl_held_fv.sv : job input held after a push
// ============================================================================

module fdb_ctrl_held_fv
  import fdb_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Register port, free in every cycle
    input logic                       i_csr_awvalid,
    input logic [  CSR_ADDR_BITS-1:0] i_csr_awaddr,
    input logic                       i_csr_wvalid,
    input logic [  CSR_DATA_BITS-1:0] i_csr_wdata,
    input logic [CSR_DATA_BITS/8-1:0] i_csr_wstrb,
    input logic                       i_csr_bready,
    input logic                       i_csr_arvalid,
    input logic [  CSR_ADDR_BITS-1:0] i_csr_araddr,
    input logic                       i_csr_rready,
    input logic                       i_take
);

  localparam int JOB_BITS = $bits(job_t);
  localparam int PARTS = 2;
  localparam int PART_BITS = (JOB_BITS + PARTS - 1) / PARTS;
  localparam int LOW_BITS = (PARTS - 1) * PART_BITS;

  // ==========================================================================
  // Design under test
  // ==========================================================================
  logic job_valid;
  logic take;

  // Outputs that no property reads
  /* verilator lint_off UNUSEDSIGNAL */
  job_t job;
  /* verilator lint_on UNUSEDSIGNAL */

  assign take = i_take && job_valid;

  /* verilator lint_off PINCONNECTEMPTY */
  fdb_ctrl u_dut (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_csr_awvalid    (i_csr_awvalid),
      .o_csr_awready    (),
      .i_csr_awaddr     (i_csr_awaddr),
      .i_csr_awprot     ('0),
      .i_csr_wvalid     (i_csr_wvalid),
      .o_csr_wready     (),
      .i_csr_wdata      (i_csr_wdata),
      .i_csr_wstrb      (i_csr_wstrb),
      .o_csr_bvalid     (),
      .i_csr_bready     (i_csr_bready),
      .o_csr_bresp      (),
      .i_csr_arvalid    (i_csr_arvalid),
      .o_csr_arready    (),
      .i_csr_araddr     (i_csr_araddr),
      .i_csr_arprot     ('0),
      .o_csr_rvalid     (),
      .i_csr_rready     (i_csr_rready),
      .o_csr_rdata      (),
      .o_csr_rresp      (),
      .i_isp_frame_start('0),
      .i_isp_row_done   ('0),
      .o_isp_started    (),
      .o_isp_frame      (),
      .o_isp_rows       (),
      .o_job_valid      (job_valid),
      .o_job            (job),
      .i_job_take       (take),
      .i_bank           ('0),
      .i_busy           (1'b0),
      .i_pose_event     (1'b0),
      .i_pose_bank      (1'b0),
      .i_rd_err         (1'b0),
      .i_rd_err_bank    (1'b0),
      .i_wr_err         (1'b0),
      .i_wr_err_bank    (1'b0),
      .i_band_drop      ('0),
      .i_band_drop_bank ('0),
      .i_win_drop       ('0),
      .i_win_drop_bank  ('0),
      .i_mesh_drop      ('0),
      .i_mesh_drop_bank ('0),
      .i_mesh_flag      ('0),
      .i_mesh_flag_bank ('0),
      .i_mesh_pace      ('0),
      .i_mesh_pace_bank ('0),
      .i_frame_done     (1'b0),
      .i_frame_done_seq ('0),
      .i_frame_done_bank(1'b0),
      .i_eye_rows       ('0),
      .i_eye_seq        ('0),
      .o_irq            ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // ==========================================================================
  // Queue input
  // ==========================================================================
  // The queue writes its lower slice from its job input in the cycle after
  // the push. The pins of the queue instance are watched, not the nets that
  // drive them.
  logic                push;
  logic [LOW_BITS-1:0] low;
  logic                push_r;
  logic [LOW_BITS-1:0] low_r;

  assign push = u_dut.u_queue.i_push;
  assign low  = u_dut.u_queue.i_job[LOW_BITS-1:0];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      push_r <= 1'b0;
    end else begin
      push_r <= push;
    end
    low_r <= low;
  end

  // ==========================================================================
  // Properties
  // ==========================================================================
`ifdef FORMAL
  fdb_fv_start u_start (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n)
  );

  always_comb begin
    if (i_rst_n) begin
      p_job_held : assert (!push_r || low == low_r);
    end
  end
`else
  p_job_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) push_r |-> low == low_r)
  else $error("control: job input changed in the cycle after a push");
`endif

endmodule
