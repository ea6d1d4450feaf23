// ============================================================================
// fdb_regfile_model.sv : behaviour shared by the register file macro models
// ============================================================================

module fdb_regfile_model #(
    parameter int WORDS = 64,
    parameter int WIDTH = 64,
    parameter int ADDR_BITS = $clog2(WORDS)
) (
    output logic [    WIDTH-1:0] rdata_out,
    input  logic [ADDR_BITS-1:0] raddr_in,
    input  logic                 ren_in,
    input  logic [    WIDTH-1:0] wdata_in,
    input  logic [ADDR_BITS-1:0] waddr_in,
    input  logic                 wen_in,
    input  logic [    WIDTH-1:0] wmask_in,
    input  logic                 rclk,
    input  logic                 wclk
);

  logic [WIDTH-1:0] mem[WORDS];

  // The Liberty arc from rclk to rdata_out has no condition, so the output is
  // only defined after an edge with ren_in high. A read of the word written at
  // the same edge is undefined too. Both give x here so that a user relying on
  // either shows up in simulation. The collision check assumes rclk and wclk
  // are the same clock.
  always @(posedge rclk) begin
    if (ren_in !== 1'b1) begin
      rdata_out <= 'x;
    end else if (wen_in === 1'b1 && waddr_in == raddr_in) begin
      rdata_out <= 'x;
    end else begin
      rdata_out <= mem[raddr_in];
    end
  end

  always @(posedge wclk) begin
    if (wen_in === 1'b1) begin
      for (int bit_index = 0; bit_index < WIDTH; bit_index++) begin
        if (wmask_in[bit_index]) begin
          mem[waddr_in][bit_index] <= wdata_in[bit_index];
        end
      end
    end else if (wen_in !== 1'b0) begin
      for (int word = 0; word < WORDS; word++) begin
        mem[word] <= 'x;
      end
    end
  end

endmodule
