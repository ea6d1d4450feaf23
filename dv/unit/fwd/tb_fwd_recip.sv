// ============================================================================
// tb_fwd_recip.sv : self-checking reciprocal testbench
// ============================================================================

module tb_fwd_recip;
  import fdb_pkg::*;

  localparam int OPERANDS = 20000;

  logic                     clk;
  logic                     rst_n;
  logic                     in_valid;
  logic [RECIP_IN_BITS-1:0] in_x;
  logic                     out_valid;
  logic [   RECIP_BITS-1:0] out_r;
  logic [              5:0] out_p;

  fdb_recip u_dut (
      .i_clk  (clk),
      .i_rst_n(rst_n),
      .i_valid(in_valid),
      .i_x    (in_x),
      .o_valid(out_valid),
      .o_r    (out_r),
      .o_p    (out_p)
  );

  // ==========================================================================
  // Reference
  // ==========================================================================
  typedef struct {
    longint unsigned x;
    longint unsigned r;
    int              p;
  } expect_t;

  function automatic expect_t model(input longint unsigned x);
    expect_t         out;
    longint unsigned normal;
    longint unsigned mant;
    longint unsigned den;
    longint unsigned seed;
    longint unsigned t;
    longint unsigned e;
    out.x = x;
    out.p = 0;
    for (int b = 0; b < RECIP_IN_BITS; b++) begin
      if (x[b]) out.p = b;
    end
    normal = (x << (47 - out.p)) & ((64'd1 << 48) - 1);
    mant   = normal >> 17;
    den    = 2049 + 2 * ((mant >> 20) & 1023);
    seed   = ((64'd1 << 28) + den) / (2 * den);
    t      = (mant * seed) >> 16;
    e      = (64'd1 << 31) - t;
    out.r  = (seed * e) >> 16;
    return out;
  endfunction

  // ==========================================================================
  // Stimulus and checks
  // ==========================================================================
  expect_t         queue   [$];
  int              passed;
  int              failed;
  int              sent;
  longint unsigned operand;

  initial clk = 1'b0;
  always #5 clk = ~clk;

  always @(posedge clk) begin
    if (rst_n && out_valid) begin
      if (queue.size() == 0) begin
        failed <= failed + 1;
        $error("unexpected reciprocal output");
      end else if (out_r != RECIP_BITS'(queue[0].r) || int'(out_p) != queue[0].p) begin
        failed <= failed + 1;
        $error("x %h: r %h p %0d, expected r %h p %0d", queue[0].x, out_r, out_p, queue[0].r,
               queue[0].p);
        void'(queue.pop_front());
      end else begin
        passed <= passed + 1;
        void'(queue.pop_front());
      end
    end
  end

  initial begin
    passed   = 0;
    failed   = 0;
    sent     = 0;
    rst_n    = 1'b0;
    in_valid = 1'b0;
    in_x     = '0;
    repeat (3) @(posedge clk);
    #1 rst_n = 1'b1;

    // operands from the first cycle after reset, with random idle cycles
    while (sent < OPERANDS) begin
      in_valid = ($urandom_range(0, 7) != 0);
      if (in_valid) begin
        if (sent < RECIP_IN_BITS) begin
          operand = 64'd1 << sent;
        end else if (sent < 2 * RECIP_IN_BITS) begin
          operand = (64'd1 << (sent - RECIP_IN_BITS + 1)) - 1;
        end else begin
          operand = {$urandom(), $urandom()};
          operand = operand >> $urandom_range(16, 63);
          if (operand == 0) operand = 1;
        end
        in_x = RECIP_IN_BITS'(operand);
        queue.push_back(model(operand));
        sent++;
      end
      @(posedge clk);
      #1;
    end
    in_valid = 1'b0;
    repeat (RECIP_LAT + 2) @(posedge clk);

    if (queue.size() != 0) begin
      failed++;
      $error("%0d reciprocal outputs missing", queue.size());
    end
    $display("fwd recip: %0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "reciprocal mismatches");
    $finish;
  end

endmodule
