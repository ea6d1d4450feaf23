// ============================================================================
// fdb_ctrl_isp.sv : ISP frame and row counters of one reference
// ============================================================================

module fdb_ctrl_isp
  import fdb_pkg::*;
#(
    parameter int ROWS_BITS = 15
) (
    input logic i_clk,
    input logic i_rst_n,

    input logic i_frame_start,
    input logic i_row_done,

    input logic [1:0]               i_bank_valid,
    input logic [1:0][SEQ_BITS-1:0] i_bank_frame,
    input logic [1:0][DIM_BITS-1:0] i_bank_height,

    output logic                o_started,
    output logic [SEQ_BITS-1:0] o_frame,
    output logic [DIM_BITS-1:0] o_rows,
    output logic [         1:0] o_short
);

  // Rows saturate at the largest value the ISP register field can show,
  // far above any frame height.
  localparam logic [DIM_BITS-1:0] ROWS_MAX = DIM_BITS'((1 << ROWS_BITS) - 1);

  logic                started_r;
  logic [SEQ_BITS-1:0] frame_r;
  logic [DIM_BITS-1:0] rows_r;
  logic                row_count;
  logic [DIM_BITS-1:0] rows_counted;

  // ==========================================================================
  // Row count
  // ==========================================================================
  // A row-done pulse in the cycle of a frame start belongs to the frame that
  // is ending, so it counts toward that frame before the short check.
  assign row_count    = i_row_done && started_r && (rows_r != ROWS_MAX);
  assign rows_counted = row_count ? rows_r + 1'b1 : rows_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      started_r <= 1'b0;
      frame_r   <= '0;
      rows_r    <= '0;
    end else if (i_frame_start) begin
      started_r <= 1'b1;
      rows_r    <= '0;
      if (started_r) begin
        frame_r <= frame_r + 1'b1;
      end
    end else begin
      rows_r <= rows_counted;
    end
  end

  // ==========================================================================
  // Short frame check
  // ==========================================================================
  always_comb begin
    for (int b = 0; b < 2; b++) begin
      o_short[b] = i_frame_start && started_r && i_bank_valid[b] &&
                   (i_bank_frame[b] == frame_r) && (rows_counted < i_bank_height[b]);
    end
  end

  assign o_started = started_r;
  assign o_frame   = frame_r;
  assign o_rows    = rows_r;

  // ==========================================================================
  // Assertions
  // ==========================================================================
`ifndef SYNTHESIS
  a_rows_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) rows_r <= ROWS_MAX)
  else $error("row count above its saturation value");
  a_idle_before_start :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !started_r |-> (frame_r == '0 && rows_r == '0))
  else $error("ISP counters moved before the first frame start");
  a_row_step :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (!i_frame_start && !i_row_done) |=> $stable(
      rows_r
  ))
  else $error("row count changed without a pulse");
`endif

endmodule
