// ============================================================================
// fdb_hfill_track.sv : hole run tracking along an emitted row
// ============================================================================

module fdb_hfill_track #(
    parameter int LEN_BITS  = 12,
    parameter int DATA_BITS = 34
) (
    input  logic                 i_clk,
    input  logic                 i_rst_n,
    input  logic                 i_step,
    input  logic                 i_first,
    input  logic                 i_hole,
    input  logic                 i_outside,
    input  logic [DATA_BITS-1:0] i_data,
    input  logic                 i_rec_has_right,
    input  logic [ LEN_BITS-1:0] i_rec_len,
    input  logic [DATA_BITS-1:0] i_rec_data,
    output logic                 o_pop,
    output logic                 o_has_left,
    output logic                 o_has_right,
    output logic [ LEN_BITS-1:0] o_len,
    output logic [ LEN_BITS-1:0] o_dist_left,
    output logic [ LEN_BITS-1:0] o_dist_right,
    output logic [DATA_BITS-1:0] o_left,
    output logic [DATA_BITS-1:0] o_right
);

  logic                 run_r;
  logic                 outside_r;
  logic                 has_left_r;
  logic                 has_right_r;
  logic [ LEN_BITS-1:0] len_r;
  logic [ LEN_BITS-1:0] dist_left_r;
  logic [ LEN_BITS-1:0] dist_right_r;
  logic [DATA_BITS-1:0] left_r;
  logic [DATA_BITS-1:0] right_r;
  logic                 start;

  // A run starts at a hole that opens the row or follows a valid or outside
  // pixel. Its record, written when the run entered, gives the length and
  // the right border, and the left border is the last valid pixel passed.
  // A run that follows an outside pixel has no left border.
  assign start = i_step && i_hole && (i_first || !run_r);
  assign o_pop = start;

  always_comb begin
    if (start) begin
      o_has_left   = !i_first && !outside_r;
      o_has_right  = i_rec_has_right;
      o_len        = i_rec_len;
      o_dist_left  = LEN_BITS'(1);
      o_dist_right = i_rec_len;
      o_right      = i_rec_data;
    end else begin
      o_has_left   = has_left_r;
      o_has_right  = has_right_r;
      o_len        = len_r;
      o_dist_left  = dist_left_r + 1'b1;
      o_dist_right = dist_right_r - 1'b1;
      o_right      = right_r;
    end
  end

  assign o_left = left_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      run_r     <= 1'b0;
      outside_r <= 1'b0;
    end else if (i_step) begin
      run_r     <= i_hole;
      outside_r <= i_outside;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_step) begin
      has_left_r   <= o_has_left;
      has_right_r  <= o_has_right;
      len_r        <= o_len;
      dist_left_r  <= o_dist_left;
      dist_right_r <= o_dist_right;
      right_r      <= o_right;
      if (!i_hole) begin
        left_r <= i_data;
      end
    end
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================
`ifndef SYNTHESIS
  a_hole_class :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_step |-> !(i_hole && i_outside))
  else $error("pixel both a hole and outside");
`endif

endmodule
