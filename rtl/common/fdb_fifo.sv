// ============================================================================
// fdb_fifo.sv : synchronous valid/ready FIFO
// ============================================================================

module fdb_fifo #(
  parameter int WIDTH = 8,
  parameter int DEPTH = 4,
  parameter int LEVEL_BITS = $clog2(DEPTH + 1)
) (
  input  logic                  i_clk,
  input  logic                  i_rst_n,
  input  logic                  i_valid,
  output logic                  o_ready,
  input  logic [WIDTH-1:0]      i_data,
  output logic                  o_valid,
  input  logic                  i_ready,
  output logic [WIDTH-1:0]      o_data,
  output logic [LEVEL_BITS-1:0] o_level
);

  localparam int PTR_BITS = (DEPTH > 1) ? $clog2(DEPTH) : 1;

  logic [PTR_BITS-1:0]   wr_ptr_r;
  logic [PTR_BITS-1:0]   rd_ptr_r;
  logic [LEVEL_BITS-1:0] level_r;
  logic [WIDTH-1:0]      mem_r [DEPTH];
  logic                  push;
  logic                  pop;

  assign o_ready = (int'(level_r) < DEPTH);
  assign o_valid = (level_r != '0);
  assign push    = i_valid && o_ready;
  assign pop     = o_valid && i_ready;
  assign o_data  = mem_r[rd_ptr_r];
  assign o_level = level_r;

  // ==========================================================================
  // Pointers
  // ==========================================================================
  function automatic logic [PTR_BITS-1:0] next_ptr(input logic [PTR_BITS-1:0] ptr);
    return (int'(ptr) == DEPTH - 1) ? '0 : ptr + 1'b1;
  endfunction

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wr_ptr_r <= '0;
      rd_ptr_r <= '0;
      level_r  <= '0;
    end else begin
      if (push) begin
        wr_ptr_r <= next_ptr(wr_ptr_r);
      end
      if (pop) begin
        rd_ptr_r <= next_ptr(rd_ptr_r);
      end
      if (push && !pop) begin
        level_r <= level_r + 1'b1;
      end else if (pop && !push) begin
        level_r <= level_r - 1'b1;
      end
    end
  end

  // ==========================================================================
  // Storage
  // ==========================================================================
  always_ff @(posedge i_clk) begin
    if (push) begin
      mem_r[wr_ptr_r] <= i_data;
    end
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================
`ifndef SYNTHESIS
  initial begin
    assert (WIDTH * DEPTH <= 4096)
    else $error("fdb_fifo holds more than 4096 bits; build it on fdb_ram_1r1w");
  end

  a_level_range : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    int'(level_r) <= DEPTH)
    else $error("level out of range");
  a_out_stable : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (o_valid && !i_ready) |=> (o_valid && $stable(o_data)))
    else $error("output changed while stalled");
  a_in_stable : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (i_valid && !o_ready) |=> i_valid)
    else $error("input valid dropped before the transfer");
`endif

endmodule
