// ============================================================================
// tb_fdb_fwd_fv.sv : random z-test requests under the checks
// ============================================================================

module tb_fdb_fwd_fv;
  import fdb_pkg::*;

  localparam int CYCLES = 200_000;
  localparam int LANE_BITS = $clog2(WORD_PIX);
  localparam int ADDR_BITS = DBAND_SLOT_BITS + WORD_IDX_BITS;
  localparam int OP_BITS = 2 + ADDR_BITS + LANE_BITS + ENTRY_BITS;

  logic                  clk;
  logic                  rst_n;
  logic                  hold;
  logic [ ADDR_BITS-1:0] watch_addr;
  logic [EWORD_BITS-1:0] fill;
  logic [EWORD_BITS-1:0] noise;
  logic                  watch_flush;
  logic                  flushed;
  logic [   OP_BITS-1:0] op;

  fdb_fwd_fv u_fv (
      .i_clk        (clk),
      .i_rst_n      (rst_n),
      .i_hold       (hold),
      .i_watch_addr (watch_addr),
      .i_fill       (fill),
      .i_noise      (noise),
      .i_watch_flush(watch_flush),
      .o_flushed    (flushed)
  );

  // The request register input is driven here instead of by the warper.
  initial begin
    force u_fv.u_dut.op_b = op;
  end

  // Forced flushes end rows that were never announced, so the checks on rows
  // in flight are off.
  initial begin
    $assertoff(0, u_fv.u_dut.a_strip_held);
    $assertoff(0, u_fv.u_dut.a_done_after_eval);
  end

  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  // ==========================================================================
  // Stimulus
  // ==========================================================================
  function automatic logic [EWORD_BITS-1:0] random_word();
    logic [EWORD_BITS-1:0] word;
    for (int l = 0; l < WORD_PIX; l++) begin
      word[l*ENTRY_BITS+:ENTRY_BITS] = ENTRY_BITS'($urandom);
    end
    return word;
  endfunction

  // Addresses are drawn near the watched word so that most requests meet it.
  function automatic logic [ADDR_BITS-1:0] random_addr();
    int pick;
    pick = $urandom_range(0, 7);
    case (pick)
      0, 1, 2: return watch_addr;
      3: return watch_addr ^ ADDR_BITS'(1);
      4: return watch_addr ^ ADDR_BITS'(1 << WORD_IDX_BITS);
      default: return ADDR_BITS'($urandom);
    endcase
  endfunction

  function automatic logic [1:0] random_kind(input int flush_weight);
    int pick;
    pick = $urandom_range(0, 99);
    if (pick < flush_weight) begin
      return 2'd2;
    end else if (pick < 70) begin
      return 2'd1;
    end
    return 2'd0;
  endfunction

  int cycles_flushed;
  int writes;
  int resets;
  int hold_weight;
  int flush_weight;

  initial begin
    cycles_flushed = 0;
    writes         = 0;
    resets         = 0;
    hold_weight    = 20;
    flush_weight   = 10;
    rst_n          = 1'b0;
    hold           = 1'b0;
    watch_addr     = '0;
    fill           = '0;
    noise          = '0;
    watch_flush    = 1'b0;
    op             = '0;

    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      @(negedge clk);
      if (cycle < 2 || $urandom_range(0, 4999) == 0) begin
        rst_n        = 1'b0;
        resets       = resets + 1;
        hold_weight  = $urandom_range(0, 60);
        flush_weight = $urandom_range(1, 30);
      end else begin
        rst_n = 1'b1;
      end
      if (!rst_n) begin
        watch_addr = ADDR_BITS'($urandom);
        fill       = random_word();
      end
      noise = random_word();
      hold = $urandom_range(0, 99) < hold_weight;
      watch_flush = $urandom_range(0, 1) == 1;
      op = {
        random_kind(flush_weight),
        rst_n ? random_addr() : ADDR_BITS'($urandom),
        LANE_BITS'($urandom),
        ENTRY_BITS'($urandom)
      };
    end

    $display("ztest sim: %0d cycles, %0d resets, %0d cycles flushed, %0d watched writes", CYCLES,
             resets, cycles_flushed, writes);
    $finish;
  end

  always @(posedge clk) begin
    if (flushed) begin
      cycles_flushed <= cycles_flushed + 1;
    end
    if (rst_n && u_fv.watch_write) begin
      writes <= writes + 1;
    end
  end

endmodule
