// ============================================================================
// fdb_mesh_check.sv : mesh flag and pace checks of row ranges
// ============================================================================

module fdb_mesh_check
  import fdb_pkg::*;
  import fdb_mesh_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input logic                i_setup,
    input logic [DIM_BITS-1:0] i_width,
    input logic [DIM_BITS-1:0] i_out_width,
    input logic                i_bank_sel,

    input logic    i_head,
    input mrange_t i_range,

    output logic o_mesh_flag,
    output logic o_mesh_flag_bank,
    output logic o_pace,
    output logic o_pace_bank,
    output logic o_idle
);

  // Ring slack times the view width, by shifts and adds of the constant
  function automatic pace_t slack_width(input logic [DIM_BITS-1:0] width);
    pace_t sum;
    sum = '0;
    for (int bit_index = 0; bit_index < 8; bit_index++) begin
      if (PACE_SLACK[bit_index]) begin
        sum = sum + (pace_t'(width) <<< bit_index);
      end
    end
    return sum;
  endfunction

  // ==========================================================================
  // Row offsets
  // ==========================================================================
  // offset_r is Y * OUT_W for the next header and slack_r the same plus
  // PACE_SLACK * W, so that one subtract gives each side of the pace test.
  pace_t offset_r;
  pace_t slack_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      offset_r <= '0;
      slack_r  <= '0;
    end else if (i_setup) begin
      offset_r <= '0;
      slack_r  <= slack_width(i_width);
    end else if (i_head) begin
      offset_r <= offset_r + pace_t'(i_out_width);
      slack_r  <= slack_r + pace_t'(i_out_width);
    end
  end

  // ==========================================================================
  // Stage 1: mesh flag
  // ==========================================================================
  logic                 s1_valid_r;
  mrange_t              s1_range_r;
  pace_t                s1_offset_r;
  pace_t                s1_slack_r;
  logic                 s1_bank_r;
  logic    [Y_BITS-1:0] released_r;
  logic    [  Y_BITS:0] span;
  logic                 flag;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s1_valid_r <= 1'b0;
    end else begin
      s1_valid_r <= i_head;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_head) begin
      s1_range_r  <= i_range;
      s1_offset_r <= offset_r;
      s1_slack_r  <= slack_r;
      s1_bank_r   <= i_bank_sel;
    end
  end

  assign span = {1'b0, s1_range_r.y_hi} - {1'b0, s1_range_r.y_lo};
  assign flag = s1_valid_r && s1_range_r.lit
                && ((int'(span) >= ZROWS) || (s1_range_r.y_lo < released_r));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      released_r       <= '0;
      o_mesh_flag      <= 1'b0;
      o_mesh_flag_bank <= 1'b0;
    end else begin
      o_mesh_flag      <= flag;
      o_mesh_flag_bank <= s1_bank_r;
      if (i_setup) begin
        released_r <= '0;
      end else if (s1_valid_r && s1_range_r.lit && (s1_range_r.y_lo > released_r)) begin
        released_r <= s1_range_r.y_lo;
      end
    end
  end

  // ==========================================================================
  // Stages 2 and 3: y_lo * W
  // ==========================================================================
  localparam int LO_BITS = Y_BITS + 1;
  localparam int W_BITS = X_BITS + 2;
  localparam int PROD_BITS = LO_BITS + W_BITS;

  logic signed [PROD_BITS-1:0] product;
  logic        [          1:0] mul_valid_r;
  logic        [          1:0] mul_lit_r;
  pace_t                       mul_offset_r[2];
  pace_t                       mul_slack_r [2];
  logic        [          1:0] mul_bank_r;

  fdb_mul #(
      .A_BITS(LO_BITS),
      .B_BITS(W_BITS),
      .P_BITS(PROD_BITS),
      .LAT   (2)
  ) u_mul_lo (
      .i_clk(i_clk),
      .i_a  ({1'b0, s1_range_r.y_lo}),
      .i_b  (W_BITS'(i_width)),
      .o_p  (product)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      mul_valid_r <= '0;
    end else begin
      mul_valid_r <= {mul_valid_r[0], s1_valid_r};
    end
  end

  always_ff @(posedge i_clk) begin
    if (s1_valid_r) begin
      mul_lit_r[0]    <= s1_range_r.lit;
      mul_offset_r[0] <= s1_offset_r;
      mul_slack_r[0]  <= s1_slack_r;
      mul_bank_r[0]   <= s1_bank_r;
    end
    if (mul_valid_r[0]) begin
      mul_lit_r[1]    <= mul_lit_r[0];
      mul_offset_r[1] <= mul_offset_r[0];
      mul_slack_r[1]  <= mul_slack_r[0];
      mul_bank_r[1]   <= mul_bank_r[0];
    end
  end

  // ==========================================================================
  // Stage 4: pace against the best earlier row
  // ==========================================================================
  // lead is y_lo * W - Y * OUT_W and behind is the same less the slack. A
  // lit row is behind pace when its lead is below the largest behind value
  // of the earlier lit rows of the frame.
  logic  s4_valid_r;
  logic  s4_lit_r;
  pace_t s4_lead_r;
  pace_t s4_behind_r;
  logic  s4_bank_r;
  logic  seen_r;
  pace_t best_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s4_valid_r <= 1'b0;
    end else begin
      s4_valid_r <= mul_valid_r[1];
    end
  end

  always_ff @(posedge i_clk) begin
    if (mul_valid_r[1]) begin
      s4_lit_r    <= mul_lit_r[1];
      s4_lead_r   <= pace_t'(product) - mul_offset_r[1];
      s4_behind_r <= pace_t'(product) - mul_slack_r[1];
      s4_bank_r   <= mul_bank_r[1];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      seen_r      <= 1'b0;
      best_r      <= '0;
      o_pace      <= 1'b0;
      o_pace_bank <= 1'b0;
    end else begin
      o_pace      <= s4_valid_r && s4_lit_r && seen_r && (s4_lead_r < best_r);
      o_pace_bank <= s4_bank_r;
      if (i_setup) begin
        seen_r <= 1'b0;
      end else if (s4_valid_r && s4_lit_r) begin
        seen_r <= 1'b1;
        if (!seen_r || (s4_behind_r > best_r)) begin
          best_r <= s4_behind_r;
        end
      end
    end
  end

  assign o_idle = !(s1_valid_r || (|mul_valid_r) || s4_valid_r);

  // ==========================================================================
  // Assertions
  // ==========================================================================
`ifndef SYNTHESIS
  initial begin
    assert (PACE_SLACK < 256)
    else $error("ring slack beyond the width of the slack product");
  end

  a_setup_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_setup |-> (o_idle && !i_head))
  else $error("frame set up while row checks are in flight");
  a_width_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    s1_valid_r |-> (i_width <= DIM_BITS'(MAX_WIDTH)))
  else $error("view width beyond MAX_WIDTH");
`endif

endmodule
