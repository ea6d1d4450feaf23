// ============================================================================
// fdb_rd_dfifo.sv : RAM-backed depth beat FIFO
// ============================================================================

module fdb_rd_dfifo #(
    parameter  int WIDTH      = 192,
    parameter  int DEPTH      = 64,
    localparam int PTR_BITS   = $clog2(DEPTH),
    localparam int LEVEL_BITS = PTR_BITS + 1
) (
    input  logic             i_clk,
    input  logic             i_rst_n,
    input  logic             i_valid,
    input  logic [WIDTH-1:0] i_data,
    output logic             o_valid,
    input  logic             i_ready,
    output logic [WIDTH-1:0] o_data,
    output logic             o_empty
);

  // The writer reserves space before it pushes, so there is no ready output.
  // Three output entries cover the one-cycle RAM read and keep one beat per
  // clock flowing.
  localparam int OUT_DEPTH = 3;
  localparam int OUT_LEVEL_BITS = $clog2(OUT_DEPTH + 1);

  logic [      PTR_BITS-1:0] wr_ptr_r;
  logic [      PTR_BITS-1:0] rd_ptr_r;
  logic [    LEVEL_BITS-1:0] level_r;
  logic                      fetch_r;
  logic                      fetch;
  logic [         WIDTH-1:0] ram_rdata;
  logic                      out_ready;
  logic [OUT_LEVEL_BITS-1:0] out_level;

  // ==========================================================================
  // RAM side
  // ==========================================================================
  assign fetch = (level_r != '0) && ((int'(out_level) + int'(fetch_r)) < OUT_DEPTH);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wr_ptr_r <= '0;
      rd_ptr_r <= '0;
      level_r  <= '0;
      fetch_r  <= 1'b0;
    end else begin
      if (i_valid) begin
        wr_ptr_r <= wr_ptr_r + 1'b1;
      end
      if (fetch) begin
        rd_ptr_r <= rd_ptr_r + 1'b1;
      end
      level_r <= level_r + LEVEL_BITS'(i_valid) - LEVEL_BITS'(fetch);
      fetch_r <= fetch;
    end
  end

  fdb_ram_1r1w #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) u_ram (
      .i_clk  (i_clk),
      .i_wen  (i_valid),
      .i_waddr(wr_ptr_r),
      .i_wdata(i_data),
      .i_ren  (fetch),
      .i_raddr(rd_ptr_r),
      .o_rdata(ram_rdata)
  );

  // ==========================================================================
  // Output buffer
  // ==========================================================================
  fdb_fifo #(
      .WIDTH(WIDTH),
      .DEPTH(OUT_DEPTH)
  ) u_out (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(fetch_r),
      .o_ready(out_ready),
      .i_data (ram_rdata),
      .o_valid(o_valid),
      .i_ready(i_ready),
      .o_data (o_data),
      .o_level(out_level)
  );

  assign o_empty = (level_r == '0) && !fetch_r && !o_valid;

  // ==========================================================================
  // Assertions
  // ==========================================================================
`ifndef SYNTHESIS
  initial begin
    assert ((1 << PTR_BITS) == DEPTH)
    else $error("DEPTH must be a power of two");
  end

  a_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_valid |-> (int'(level_r) < DEPTH))
  else $error("push into a full depth FIFO");
  a_out_space :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) fetch_r |-> out_ready)
  else $error("RAM word fetched without room in the output buffer");
  a_out_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (o_valid && !i_ready) |=> (o_valid && $stable(
      o_data
  )))
  else $error("output beat changed before it was taken");
`endif

endmodule
