// ============================================================================
// tb_fdb_ctrl_fv.sv : random pushes, takes and clears under the checks
// ============================================================================

module tb_fdb_ctrl_fv;
  import fdb_pkg::*;

  localparam int CYCLES = 100_000;

  logic clk;
  logic rst_n;
  logic take;
  logic push;
  logic clear;
  logic staged;

  fdb_ctrl_fv u_fv (
      .i_clk  (clk),
      .i_rst_n(rst_n),
      .i_take (take)
  );

  // The decoded CTRL write is driven here instead of by the register port.
  initial begin
    force u_fv.u_dut.push_req = push;
    force u_fv.u_dut.clr_cnt = clear;
    force u_fv.u_dut.stage_ok = staged;
  end

  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  // ==========================================================================
  // Stimulus
  // ==========================================================================
  int resets;
  int refused;
  int full_refused;
  int push_weight;
  int take_weight;

  initial begin
    resets       = 0;
    refused      = 0;
    full_refused = 0;
    push_weight  = 50;
    take_weight  = 50;
    rst_n        = 1'b0;
    take         = 1'b0;
    push         = 1'b0;
    clear        = 1'b0;
    staged       = 1'b1;

    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      @(negedge clk);
      if (cycle < 2 || $urandom_range(0, 4999) == 0) begin
        rst_n       = 1'b0;
        resets      = resets + 1;
        push_weight = $urandom_range(10, 90);
        take_weight = $urandom_range(10, 90);
      end else begin
        rst_n = 1'b1;
      end
      push   = $urandom_range(0, 99) < push_weight;
      take   = $urandom_range(0, 99) < take_weight;
      clear  = $urandom_range(0, 999) == 0;
      staged = $urandom_range(0, 19) != 0;
    end

    $display("ctrl sim: %0d cycles, %0d resets, %0d pushes refused, %0d of them to a full queue",
             CYCLES, resets, refused, full_refused);
    $finish;
  end

  always @(posedge clk) begin
    if (rst_n && u_fv.refuse) begin
      refused <= refused + 1;
    end
    if (rst_n && push && int'(u_fv.held_r) == JOB_QUEUE_DEPTH) begin
      full_refused <= full_refused + 1;
    end
  end

endmodule
