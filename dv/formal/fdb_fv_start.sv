// ============================================================================
// fdb_fv_start.sv : proofs start in reset
// ============================================================================

module fdb_fv_start (
    input logic i_clk,
    input logic i_rst_n
);

`ifdef FORMAL
  logic first_r = 1'b1;

  always_ff @(posedge i_clk) begin
    first_r <= 1'b0;
  end

  always_comb begin
    if (first_r) begin
      assume (!i_rst_n);
    end
  end
`endif

endmodule
