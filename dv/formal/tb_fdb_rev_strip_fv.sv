// ============================================================================
// tb_fdb_rev_strip_fv.sv : random held windows against the strip rule
// ============================================================================

module tb_fdb_rev_strip_fv;
  import fdb_pkg::*;

  localparam int CYCLES = 200_000;

  logic                       clk;
  logic [       DIM_BITS-1:0] height;
  logic [STRIP_LOG2_BITS-1:0] log2;
  logic [         Y_BITS-1:0] lo;
  logic [         Y_BITS-1:0] top;

  fdb_rev_strip_fv u_fv (
      .i_clk   (clk),
      .i_height(height),
      .i_log2  (log2),
      .i_lo    (lo),
      .i_top   (top)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  // ==========================================================================
  // Stimulus
  // ==========================================================================
  // Even heights up to MAX_HEIGHT, strip sizes from STRIP_MIN to one strip
  // per frame, and held ranges of up to ZROWS rows, a third of them placed
  // across a strip boundary.
  int pairs;
  int singles;

  initial begin
    pairs   = 0;
    singles = 0;
    height  = DIM_BITS'(2);
    log2    = STRIP_LOG2_BITS'(Y_BITS);
    lo      = '0;
    top     = '0;
    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      int rows;
      int start;
      @(negedge clk);
      height = DIM_BITS'(2 * $urandom_range(1, MAX_HEIGHT / 2));
      log2   = STRIP_LOG2_BITS'($urandom_range(STRIP_MIN_LOG2, Y_BITS));
      rows   = $urandom_range(1, (ZROWS < int'(height)) ? ZROWS : int'(height));
      if ($urandom_range(0, 2) == 0 && int'(height) > (1 << log2)) begin
        start = (1 << log2) * $urandom_range(1, int'(height) >> log2) - $urandom_range(0, rows - 1);
      end else begin
        start = $urandom_range(0, int'(height) - rows);
      end
      if (start + rows > int'(height)) begin
        start = int'(height) - rows;
      end
      lo  = Y_BITS'(start);
      top = Y_BITS'(start + rows - 1);
      @(posedge clk);
      if (u_fv.strip_hi != u_fv.strip_lo) begin
        pairs = pairs + 1;
      end else begin
        singles = singles + 1;
      end
    end

    if (pairs == 0 || singles == 0) begin
      $error("strip sim: windows of one strip or of two strips never drawn");
    end
    $display("strip sim: %0d windows, %0d on one strip, %0d on two", CYCLES, singles, pairs);
    $finish;
  end

endmodule
