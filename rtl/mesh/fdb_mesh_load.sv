// ============================================================================
// fdb_mesh_load.sv : mesh unit knot row loader
// ============================================================================

module fdb_mesh_load
  import fdb_pkg::*;
  import fdb_mesh_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input bank_t [1:0] i_bank,

    input logic                     i_knot_valid,
    input logic [AXI_DATA_BITS-1:0] i_knot_data,
    input logic [KNOT_ROW_BITS-1:0] i_knot_free,

    output logic                    o_wen,
    output logic   [KADDR_BITS-1:0] o_waddr,
    output kword_t                  o_wdata,
    output logic                    o_row_done
);

  typedef enum logic {
    ST_IDLE,
    ST_LOAD
  } state_e;

  state_e                     state_r;
  logic   [     SEQ_BITS-1:0] frame_r;
  logic   [    KROW_BITS-1:0] rows_left_r;
  logic   [   KADDR_BITS-1:0] last_beat_r;
  logic   [   KADDR_BITS-1:0] beat_r;
  logic   [   KADDR_BITS-1:0] row_base_r;
  logic   [   KADDR_BITS-1:0] waddr_r;
  logic   [KNOT_ROW_BITS-1:0] row_r;
  logic                       beat_valid_r;
  logic   [AXI_DATA_BITS-1:0] beat_data_r;

  // ==========================================================================
  // Frame following
  // ==========================================================================
  // Frames of a job without the mesh own no knot rows and are passed over.
  // A row of OUT_W / 32 + 1 knots fills OUT_W / 128 + 1 beats.
  logic                       start;
  logic                       start_mesh;
  logic   [     DIM_BITS-1:0] start_out_width;
  logic   [     DIM_BITS-1:0] start_out_height;
  logic   [     DIM_BITS-1:0] cells_down;

  assign start_mesh = i_bank[frame_r[0]].job.mesh_en;
  assign start_out_width = i_bank[frame_r[0]].job.out_width;
  assign start_out_height = i_bank[frame_r[0]].job.out_height;
  assign start            = (state_r == ST_IDLE) && i_bank[frame_r[0]].valid
                            && (i_bank[frame_r[0]].job.seq == frame_r);
  assign cells_down = (start_out_height + DIM_BITS'(CELL - 1)) >> CELL_LOG2;

  // ==========================================================================
  // Beat input and saturation
  // ==========================================================================
  function automatic kcoord_t saturate(input logic [31:0] value);
    if (!value[31] && (|value[30:KNOT_BITS-1])) begin
      return {1'b0, {(KNOT_BITS - 1) {1'b1}}};
    end else if (value[31] && !(&value[30:KNOT_BITS-1])) begin
      return {1'b1, {(KNOT_BITS - 1) {1'b0}}};
    end
    return value[KNOT_BITS-1:0];
  endfunction

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      beat_valid_r <= 1'b0;
    end else begin
      beat_valid_r <= i_knot_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_knot_valid) begin
      beat_data_r <= i_knot_data;
    end
  end

  always_comb begin
    for (int lane = 0; lane < KNOTS_PER_BEAT; lane++) begin
      o_wdata[lane].x = saturate(beat_data_r[64*lane+:32]);
      o_wdata[lane].y = saturate(beat_data_r[64*lane+32+:32]);
    end
  end

  // ==========================================================================
  // Buffer rows
  // ==========================================================================
  function automatic logic [KADDR_BITS-1:0] next_base(input logic [KADDR_BITS-1:0] base);
    return (int'(base) == (KNOT_SLOTS - 1) * KNOT_WORDS) ? '0 : base + KADDR_BITS'(KNOT_WORDS);
  endfunction

  logic row_last;

  assign row_last   = (beat_r == last_beat_r);
  assign o_wen      = i_rst_n && beat_valid_r;
  assign o_waddr    = waddr_r;
  assign o_row_done = beat_valid_r && row_last;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r     <= ST_IDLE;
      frame_r     <= '0;
      rows_left_r <= '0;
      last_beat_r <= '0;
      beat_r      <= '0;
      row_base_r  <= '0;
      waddr_r     <= '0;
      row_r       <= '0;
    end else begin
      if (start) begin
        if (start_mesh) begin
          state_r <= ST_LOAD;
          rows_left_r <= KROW_BITS'(cells_down + 1'b1);
          last_beat_r <= KADDR_BITS'(start_out_width >> (CELL_LOG2 + LANE_BITS));
        end else begin
          frame_r <= frame_r + 1'b1;
        end
      end

      if (beat_valid_r) begin
        beat_r  <= beat_r + 1'b1;
        waddr_r <= waddr_r + 1'b1;
        if (row_last) begin
          beat_r      <= '0;
          row_base_r  <= next_base(row_base_r);
          waddr_r     <= next_base(row_base_r);
          row_r       <= row_r + 1'b1;
          rows_left_r <= rows_left_r - 1'b1;
          if (rows_left_r == KROW_BITS'(1)) begin
            state_r <= ST_IDLE;
            frame_r <= frame_r + 1'b1;
          end
        end
      end
    end
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================
`ifndef SYNTHESIS
  a_beat_in_frame :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) beat_valid_r |-> (state_r == ST_LOAD))
  else $error("knot beat outside a frame with the mesh enabled");
  a_row_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    beat_valid_r |-> ((i_knot_free - row_r - 1'b1) < KNOT_ROW_BITS'(KNOT_SLOTS)))
  else $error("knot row %0d written over a row still in use (free %0d)", row_r, i_knot_free);
  a_row_fits :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    beat_valid_r |-> (int'(beat_r) < KNOT_WORDS))
  else $error("knot row longer than a buffer slot");
  a_start_size :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (start && start_mesh) |-> ((start_out_width <= DIM_BITS'(MAX_WIDTH))
                                      && (start_out_height <= DIM_BITS'(MAX_HEIGHT))
                                      && (start_out_width >= DIM_BITS'(2 * CELL))
                                      && (start_out_height >= DIM_BITS'(2))))
  else $error("output size outside the supported range");
`endif

endmodule
