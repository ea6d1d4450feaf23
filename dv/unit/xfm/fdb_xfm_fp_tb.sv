// ============================================================================
// fdb_xfm_fp_tb.sv : binary64 multiplier, adder and maximum testbench
// ============================================================================

module fdb_xfm_fp_tb;

  import fdb_xfm_pkg::*;

  import "DPI-C" function void fp_operands(
    input int n,
    output longint a,
    output longint b
  );
  import "DPI-C" function longint fp_expect(
    input int op,
    input longint a,
    input longint b
  );
  import "DPI-C" function int fp_match(
    input longint got,
    input longint want
  );
  import "DPI-C" function int fp_iteration_check();

  localparam int VECTORS = 200000;

  logic clk;
  fp_t  a;
  fp_t  b;
  logic sub;
  fp_t  product;
  fp_t  sum;
  fp_t  maximum;

  fdb_xfm_fmul u_fmul (
      .i_clk(clk),
      .i_a  (a),
      .i_b  (b),
      .o_p  (product)
  );

  fdb_xfm_fadd u_fadd (
      .i_clk(clk),
      .i_a  (a),
      .i_b  (b),
      .i_sub(sub),
      .o_s  (sum)
  );

  fdb_xfm_aux u_aux (
      .i_clk  (clk),
      .i_op   (XOP_FMAX),
      .i_cond (COND_POS),
      .i_a    (a),
      .i_b    (b),
      .o_value(maximum)
  );

  initial clk = 1'b0;
  always #5 clk = !clk;

  fp_t  a_hist  [EXEC_LAT+1];
  fp_t  b_hist  [EXEC_LAT+1];
  logic sub_hist[EXEC_LAT+1];
  int   passed;
  int   failed;

  task automatic compare(input string name, input fp_t x, input fp_t y, input fp_t got,
                         input fp_t want);
    if (fp_match(longint'(got), longint'(want)) != 0) begin
      passed++;
    end else begin
      failed++;
      if (failed < 20) begin
        $display("xfm_fp: %s %h %h got %h expected %h", name, x, y, got, want);
      end
    end
  endtask

  initial begin
    longint x;
    longint y;
    passed = 0;
    failed = 0;
    for (int n = 0; n < VECTORS + EXEC_LAT; n++) begin
      @(negedge clk);
      fp_operands(n, x, y);
      a   = fp_t'(x);
      b   = fp_t'(y);
      sub = 1'($urandom);
      for (int k = EXEC_LAT; k > 0; k--) begin
        a_hist[k]   = a_hist[k-1];
        b_hist[k]   = b_hist[k-1];
        sub_hist[k] = sub_hist[k-1];
      end
      a_hist[0]   = a;
      b_hist[0]   = b;
      sub_hist[0] = sub;
      if (n >= EXEC_LAT) begin
        compare("mul", a_hist[EXEC_LAT], b_hist[EXEC_LAT], product, fp_t'(fp_expect(
                0, longint'(a_hist[EXEC_LAT]), longint'(b_hist[EXEC_LAT]))));
        compare(sub_hist[EXEC_LAT] ? "sub" : "add", a_hist[EXEC_LAT], b_hist[EXEC_LAT], sum,
                fp_t'(fp_expect(
                sub_hist[EXEC_LAT] ? 2 : 1, longint'(a_hist[EXEC_LAT]), longint'(b_hist[EXEC_LAT])
                )));
        compare("max", a_hist[EXEC_LAT], b_hist[EXEC_LAT], maximum, fp_t'(fp_expect(
                3, longint'(a_hist[EXEC_LAT]), longint'(b_hist[EXEC_LAT]))));
      end
    end
    if (fp_iteration_check() != 0) begin
      $display("xfm_fp: iterations miss the stated accuracy");
      failed++;
    end
    $display("xfm_fp: %0d passed, %0d failed", passed, failed);
    if (failed != 0) begin
      $fatal(1);
    end
    $finish;
  end

endmodule
