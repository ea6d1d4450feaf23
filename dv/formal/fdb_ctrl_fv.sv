// ============================================================================
// fdb_ctrl_fv.sv : refused pushes and their counter
// ============================================================================

module fdb_ctrl_fv
  import fdb_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input logic i_take
);

  localparam int LEVEL_BITS = $clog2(JOB_QUEUE_DEPTH + 1);
  localparam int CNT_BITS = 32;

  // Position of CNT_REFUSED among the control unit's counters
  localparam int REFUSED = 4;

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
      .i_csr_awvalid    (1'b0),
      .o_csr_awready    (),
      .i_csr_awaddr     ('0),
      .i_csr_awprot     ('0),
      .i_csr_wvalid     (1'b0),
      .o_csr_wready     (),
      .i_csr_wdata      ('0),
      .i_csr_wstrb      ('0),
      .o_csr_bvalid     (),
      .i_csr_bready     (1'b1),
      .o_csr_bresp      (),
      .i_csr_arvalid    (1'b0),
      .o_csr_arready    (),
      .i_csr_araddr     ('0),
      .i_csr_arprot     ('0),
      .o_csr_rvalid     (),
      .i_csr_rready     (1'b1),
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
  // Push requests
  // ==========================================================================
  // The proof cuts the decoded CTRL write free and the testbench forces it,
  // so pushes, clears and staging checks come in any combination.
  logic                  push;
  logic                  clear;
  logic                  staged;
  logic                  refuse;
  logic [LEVEL_BITS-1:0] held_r;
  logic [  CNT_BITS-1:0] refused_r;
  logic                  refuse_r;
  logic                  clear_r;

  assign push   = u_dut.push_req;
  assign clear  = u_dut.clr_cnt;
  assign staged = u_dut.stage_ok;
  assign refuse = push && (int'(held_r) == JOB_QUEUE_DEPTH || !staged);

  // ==========================================================================
  // Queue level and refusal count
  // ==========================================================================
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      held_r <= '0;
    end else begin
      held_r <= held_r + LEVEL_BITS'(push && !refuse) - LEVEL_BITS'(take);
    end
  end

  // Counter events and the clear are registered before the count
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      refuse_r <= 1'b0;
      clear_r  <= 1'b0;
    end else begin
      refuse_r <= refuse;
      clear_r  <= clear;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || clear_r) begin
      refused_r <= '0;
    end else if (refuse_r && refused_r != '1) begin
      refused_r <= refused_r + 1'b1;
    end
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
      l_head : assert (!u_dut.u_queue.head_r || held_r != '0);
      l_held : assert (int'(held_r) <= JOB_QUEUE_DEPTH);

      p_level : assert (u_dut.queue_level == held_r);
      l_refuse_event : assert (u_dut.refused_r == refuse_r);
      p_counted : assert (u_dut.count_r[REFUSED] == refused_r);
      p_full_refused : assert (!push || int'(held_r) < JOB_QUEUE_DEPTH || !u_dut.push_accept);
    end
  end
`else
  l_head :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) u_dut.u_queue.head_r |-> held_r != '0)
  else $error("control: job offered with none held");
  l_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) int'(held_r) <= JOB_QUEUE_DEPTH)
  else $error("control: more jobs held than the queue has entries");

  p_level :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) u_dut.queue_level == held_r)
  else $error("control: queue level differs from the pushes accepted");
  p_counted :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) u_dut.count_r[REFUSED] == refused_r)
  else $error("control: CNT_REFUSED differs from the pushes refused");
  p_full_refused :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    push && int'(held_r) == JOB_QUEUE_DEPTH |-> !u_dut.push_accept)
  else $error("control: push to a full queue accepted");
`endif

endmodule
