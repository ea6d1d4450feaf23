// ============================================================================
// fdb_cov_wr.sv : write engine backpressure cover points
// ============================================================================

module fdb_cov_wr (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_awvalid,
    input logic i_awready,
    input logic i_wvalid,
    input logic i_wready,
    input logic i_wlast,
    input logic i_bvalid,
    input logic i_bready
);

  // Bursts whose last beat was sent and whose response has not come back
  logic [7:0] due_r;
  logic       aw_stall;
  logic       w_stall;
  logic       b_stall;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      due_r <= '0;
    end else begin
      due_r <= due_r + 8'(i_wvalid && i_wready && i_wlast) - 8'(i_bvalid && i_bready);
    end
  end

  assign aw_stall = i_awvalid && !i_awready;
  assign w_stall  = i_wvalid && !i_wready;
  assign b_stall  = (due_r != '0) && !i_bvalid;

  c_wr_all_stalled :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) aw_stall && w_stall && b_stall);

endmodule

bind fdb_wr fdb_cov_wr u_cov_wr (
    .i_clk    (i_clk),
    .i_rst_n  (i_rst_n),
    .i_awvalid(o_wr_awvalid),
    .i_awready(i_wr_awready),
    .i_wvalid (o_wr_wvalid),
    .i_wready (i_wr_wready),
    .i_wlast  (o_wr_wlast),
    .i_bvalid (i_wr_bvalid),
    .i_bready (o_wr_bready)
);
