// ============================================================================
// tb_fdb_ctrl_queue_fv.sv : random job queue traffic under the checks
// ============================================================================

module tb_fdb_ctrl_queue_fv;
  import fdb_pkg::*;

  localparam int CYCLES = 100_000;
  localparam int JOB_BITS = $bits(job_t);
  localparam int LOW_BITS = (JOB_BITS + 1) / 2;

  logic clk;
  logic rst_n;
  logic push;
  job_t job;
  job_t held;
  logic take;
  logic tag;

  fdb_ctrl_queue_fv u_fv (
      .i_clk  (clk),
      .i_rst_n(rst_n),
      .i_push (push),
      .i_job  (job),
      .i_take (take),
      .i_tag  (tag)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  // ==========================================================================
  // Stimulus
  // ==========================================================================
  function automatic job_t random_job();
    logic [JOB_BITS-1:0] bits;
    for (int i = 0; i < JOB_BITS; i += 32) begin
      bits[i+:32] = $urandom;
    end
    return job_t'(bits);
  endfunction

  int resets;
  int pushes;
  int takes;
  int tag_hits;
  int push_weight;
  int take_weight;

  initial begin
    resets      = 0;
    pushes      = 0;
    takes       = 0;
    tag_hits    = 0;
    push_weight = 50;
    take_weight = 50;
    rst_n       = 1'b0;
    push        = 1'b0;
    take        = 1'b0;
    tag         = 1'b0;
    job         = '0;

    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      @(negedge clk);

      // The queue writes its lower slice from the job input in the cycle
      // after a push, so those bits are held for that cycle.
      held = job;
      job  = random_job();
      if (u_fv.push_r) begin
        job[LOW_BITS-1:0] = held[LOW_BITS-1:0];
      end

      if (cycle < 2 || $urandom_range(0, 4999) == 0) begin
        rst_n       = 1'b0;
        resets      = resets + 1;
        push_weight = $urandom_range(10, 90);
        take_weight = $urandom_range(10, 90);
      end else begin
        rst_n = 1'b1;
      end
      push = $urandom_range(0, 99) < push_weight;
      take = $urandom_range(0, 99) < take_weight;
      tag  = $urandom_range(0, 3) == 0;
    end

    $display("queue sim: %0d cycles, %0d resets, %0d pushes, %0d takes, %0d tagged jobs taken",
             CYCLES, resets, pushes, takes, tag_hits);
    $finish;
  end

  always @(posedge clk) begin
    if (rst_n && u_fv.push) begin
      pushes <= pushes + 1;
    end
    if (rst_n && u_fv.take) begin
      takes <= takes + 1;
    end
    if (rst_n && u_fv.tag_taken) begin
      tag_hits <= tag_hits + 1;
    end
  end

endmodule
