// ============================================================================
// fdb_ram_box.sv : placeholder SRAM for builds without macros
// ============================================================================

// Synthesis keeps this module as a black box and times it at its pins. The
// body below is its simulation model and behaves as fdb_ram_1r1w.

module fdb_ram_box #(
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

endmodule
