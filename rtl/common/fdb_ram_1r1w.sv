// ============================================================================
// fdb_ram_1r1w.sv : one-read one-write RAM wrapper
// ============================================================================

module fdb_ram_1r1w #(
  parameter int WIDTH = 32,
  parameter int DEPTH = 64,
  parameter int ADDR_BITS = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
  input  logic                 i_clk,
  input  logic                 i_wen,
  input  logic [ADDR_BITS-1:0] i_waddr,
  input  logic [WIDTH-1:0]     i_wdata,
  input  logic                 i_ren,
  input  logic [ADDR_BITS-1:0] i_raddr,
  output logic [WIDTH-1:0]     o_rdata
);

  // Read data appears one cycle after i_ren and holds until the next read.
  // A read and a write of one address in the same cycle return the old word.

  logic [WIDTH-1:0] mem_r [DEPTH];
  logic [WIDTH-1:0] rdata_r;

  always_ff @(posedge i_clk) begin
    if (i_wen) begin
      mem_r[i_waddr] <= i_wdata;
    end
    if (i_ren) begin
      rdata_r <= mem_r[i_raddr];
    end
  end

  assign o_rdata = rdata_r;

  // ==========================================================================
  // Assertions
  // ==========================================================================
`ifndef SYNTHESIS
  a_waddr_range : assert property (@(posedge i_clk) i_wen |-> (int'(i_waddr) < DEPTH))
    else $error("write address out of range");
  a_raddr_range : assert property (@(posedge i_clk) i_ren |-> (int'(i_raddr) < DEPTH))
    else $error("read address out of range");
`endif

endmodule
