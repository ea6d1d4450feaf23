// ============================================================================
// tb_fdb_ctrl_done_fv.sv : random completions and pops under the checks
// ============================================================================

module tb_fdb_ctrl_done_fv;
  import fdb_pkg::*;

  localparam int CYCLES = 100_000;

  logic                   clk;
  logic                   rst_n;
  logic                   push;
  logic    [SEQ_BITS-1:0] seq;
  fflags_t                flags;
  logic                   pop;
  logic                   tag;

  fdb_ctrl_done_fv u_fv (
      .i_clk  (clk),
      .i_rst_n(rst_n),
      .i_push (push),
      .i_seq  (seq),
      .i_flags(flags),
      .i_pop  (pop),
      .i_tag  (tag)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  // ==========================================================================
  // Stimulus
  // ==========================================================================
  int resets;
  int kept;
  int lost;
  int tag_hits;
  int push_weight;
  int pop_weight;

  initial begin
    resets      = 0;
    kept        = 0;
    lost        = 0;
    tag_hits    = 0;
    push_weight = 50;
    pop_weight  = 50;
    rst_n       = 1'b0;
    push        = 1'b0;
    pop         = 1'b0;
    tag         = 1'b0;
    seq         = '0;
    flags       = '0;

    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      @(negedge clk);
      if (cycle < 2 || $urandom_range(0, 4999) == 0) begin
        rst_n       = 1'b0;
        resets      = resets + 1;
        push_weight = $urandom_range(10, 90);
        pop_weight  = $urandom_range(10, 90);
      end else begin
        rst_n = 1'b1;
      end
      push  = $urandom_range(0, 99) < push_weight;
      pop   = $urandom_range(0, 99) < pop_weight;
      tag   = $urandom_range(0, 3) == 0;
      seq   = SEQ_BITS'($urandom);
      flags = fflags_t'($urandom);
    end

    $display("done sim: %0d cycles, %0d resets, %0d kept, %0d lost, %0d tagged entries popped",
             CYCLES, resets, kept, lost, tag_hits);
    $finish;
  end

  always @(posedge clk) begin
    if (rst_n && u_fv.keep) begin
      kept <= kept + 1;
    end
    if (rst_n && u_fv.lose) begin
      lost <= lost + 1;
    end
    if (rst_n && u_fv.tag_popped) begin
      tag_hits <= tag_hits + 1;
    end
  end

endmodule
