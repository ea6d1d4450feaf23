// ============================================================================
// fdb_mesh_col.sv : mesh knot column values, seeds and row range
// ============================================================================

module fdb_mesh_col
  import fdb_pkg::*;
  import fdb_mesh_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Column operations, one a cycle at most
    input logic                   i_op_valid,
    input logic   [ COL_BITS-1:0] i_op_col,
    input logic                   i_op_first,
    input logic                   i_op_seed,
    input logic                   i_op_write,
    input logic                   i_op_reload,
    input logic                   i_op_identity,
    input logic   [KROW_BITS-1:0] i_op_krow,
    input kword_t                 i_knot_rdata,

    // Row header from the range of the last pass
    input logic i_head,
    input rnd_t i_last_row,

    output logic   o_item_valid,
    output mitem_t o_item,
    output logic   o_idle
);

  typedef struct packed {
    logic                 seed;
    logic                 write;
    logic                 reload;
    logic                 identity;
    logic                 first;
    logic [COL_BITS-1:0]  col;
    logic [KROW_BITS-1:0] krow;
  } op_t;

  localparam int KNOT_SHIFT = KNOT_FRAC + CELL_LOG2;

  function automatic knot_t identity_knot(input logic [COL_BITS-1:0] col,
                                          input logic [KROW_BITS-1:0] krow);
    knot_t knot;
    knot.x = kcoord_t'(col) <<< KNOT_SHIFT;
    knot.y = kcoord_t'(krow) <<< KNOT_SHIFT;
    return knot;
  endfunction

  // ==========================================================================
  // Stage A: state read and upper knot
  // ==========================================================================
  // The sender reads the upper knot word in the cycle before a cell start
  // operation, so the knot buffer shows it in the issue cycle and the lower
  // word one cycle later, beside the state.
  op_t   op;
  knot_t up_identity;
  logic  a_valid_r;
  op_t   a_op_r;
  knot_t a_up_r;
  col_t  state_rdata;

  always_comb begin
    op          = '0;
    op.seed     = i_op_seed;
    op.write    = i_op_write;
    op.reload   = i_op_reload;
    op.identity = i_op_identity;
    op.first    = i_op_first;
    op.col      = i_op_col;
    op.krow     = i_op_krow;
  end

  assign up_identity = identity_knot(i_op_col, i_op_krow);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      a_valid_r <= 1'b0;
    end else begin
      a_valid_r <= i_op_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_op_valid) begin
      a_op_r <= op;
      a_up_r <= i_op_identity ? up_identity : i_knot_rdata[i_op_col[LANE_BITS-1:0]];
    end
  end

  // ==========================================================================
  // Stage B: old state and both knots
  // ==========================================================================
  logic                 b_valid_r;
  logic                 b_send_r;
  logic                 b_write_r;
  logic                 b_reload_r;
  logic                 b_first_r;
  logic  [COL_BITS-1:0] b_col_r;
  col_t                 b_old_r;
  knot_t                b_up_r;
  knot_t                b_low_r;
  knot_t                low_identity;

  assign low_identity = identity_knot(a_op_r.col, a_op_r.krow + 1'b1);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      b_valid_r <= 1'b0;
    end else begin
      b_valid_r <= a_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (a_valid_r) begin
      b_send_r <= a_op_r.seed;
      b_write_r <= a_op_r.write;
      b_reload_r <= a_op_r.reload;
      b_first_r <= a_op_r.first;
      b_col_r <= a_op_r.col;
      b_old_r <= state_rdata;
      b_up_r <= a_up_r;
      b_low_r <= a_op_r.identity ? low_identity : i_knot_rdata[a_op_r.col[LANE_BITS-1:0]];
    end
  end

  // ==========================================================================
  // Stage C: next column values and the seed of the column before
  // ==========================================================================
  // Inside a cell row each column adds its step. At a cell row start the
  // value is reloaded from the upper knot, which equals the running sum.
  pcol_t               next_px;
  pcol_t               next_py;
  logic  [PCOL_BITS:0] seed_dx;
  logic  [PCOL_BITS:0] seed_dy;
  col_t                next_state;
  pcol_t               prev_px_r;
  pcol_t               prev_py_r;

  fdb_add #(
      .WIDTH(PCOL_BITS)
  ) u_add_px (
      .i_a  (b_old_r.px),
      .i_b  (PCOL_BITS'(b_old_r.dx)),
      .i_cin(1'b0),
      .o_sum(next_px)
  );

  fdb_add #(
      .WIDTH(PCOL_BITS)
  ) u_add_py (
      .i_a  (b_old_r.py),
      .i_b  (PCOL_BITS'(b_old_r.dy)),
      .i_cin(1'b0),
      .o_sum(next_py)
  );

  fdb_add #(
      .WIDTH(PCOL_BITS + 1)
  ) u_add_dx (
      .i_a  ((PCOL_BITS + 1)'(b_old_r.px)),
      .i_b  (~(PCOL_BITS + 1)'(prev_px_r)),
      .i_cin(1'b1),
      .o_sum(seed_dx)
  );

  fdb_add #(
      .WIDTH(PCOL_BITS + 1)
  ) u_add_dy (
      .i_a  ((PCOL_BITS + 1)'(b_old_r.py)),
      .i_b  (~(PCOL_BITS + 1)'(prev_py_r)),
      .i_cin(1'b1),
      .o_sum(seed_dy)
  );

  always_comb begin
    if (b_reload_r) begin
      next_state.px = pcol_t'(b_up_r.x) <<< CELL_LOG2;
      next_state.py = pcol_t'(b_up_r.y) <<< CELL_LOG2;
      next_state.dx = step_t'(b_low_r.x) - step_t'(b_up_r.x);
      next_state.dy = step_t'(b_low_r.y) - step_t'(b_up_r.y);
    end else begin
      next_state.px = next_px;
      next_state.py = next_py;
      next_state.dx = b_old_r.dx;
      next_state.dy = b_old_r.dy;
    end
  end

  logic                  c_valid_r;
  logic                  c_send_r;
  logic                  c_write_r;
  logic                  c_first_r;
  logic   [COL_BITS-1:0] c_col_r;
  col_t                  c_state_r;
  mseed_t                c_seed_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      c_valid_r <= 1'b0;
    end else begin
      c_valid_r <= b_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (b_valid_r) begin
      c_send_r    <= b_send_r;
      c_write_r   <= b_write_r;
      c_first_r   <= b_first_r;
      c_col_r     <= b_col_r;
      c_state_r   <= next_state;
      c_seed_r.x  <= mpos_t'(prev_px_r) <<< CELL_LOG2;
      c_seed_r.y  <= mpos_t'(prev_py_r) <<< CELL_LOG2;
      c_seed_r.dx <= mpos_t'($signed(seed_dx));
      c_seed_r.dy <= mpos_t'($signed(seed_dy));
      prev_px_r   <= b_old_r.px;
      prev_py_r   <= b_old_r.py;
    end
  end

  // ==========================================================================
  // Column state
  // ==========================================================================
  fdb_ram_1r1w #(
      .WIDTH($bits(col_t)),
      .DEPTH(MESH_KNOTS_MAX)
  ) u_state (
      .i_clk  (i_clk),
      .i_wen  (i_rst_n && c_valid_r && c_write_r),
      .i_waddr(c_col_r),
      .i_wdata(c_state_r),
      .i_ren  (i_rst_n && i_op_valid),
      .i_raddr(i_op_col),
      .o_rdata(state_rdata)
  );

  // ==========================================================================
  // Stage D: rounded row and the range of the pass
  // ==========================================================================
  logic [RND_BITS:0] half_up;
  logic              d_valid_r;
  logic              d_first_r;
  rnd_t              d_row_r;
  rnd_t              lo_r;
  rnd_t              hi_r;

  assign half_up = {c_state_r.py[PCOL_BITS-1], c_state_r.py[PCOL_BITS-1:PCOL_FRAC-1]} + 1'b1;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      d_valid_r <= 1'b0;
    end else begin
      d_valid_r <= c_valid_r && c_write_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (c_valid_r) begin
      d_first_r <= c_first_r;
      d_row_r   <= rnd_t'(half_up >> 1);
    end
    if (d_valid_r) begin
      if (d_first_r || (d_row_r < lo_r)) begin
        lo_r <= d_row_r;
      end
      if (d_first_r || (d_row_r > hi_r)) begin
        hi_r <= d_row_r;
      end
    end
  end

  // ==========================================================================
  // Header
  // ==========================================================================
  mrange_t range;
  logic    h_valid_r;
  mrange_t h_range_r;

  function automatic logic [Y_BITS-1:0] clamp(input rnd_t row, input rnd_t last);
    if (row[RND_BITS-1]) begin
      return '0;
    end else if (row > last) begin
      return last[Y_BITS-1:0];
    end
    return row[Y_BITS-1:0];
  endfunction

  assign range.lit  = !hi_r[RND_BITS-1] && (lo_r <= i_last_row);
  assign range.y_lo = clamp(lo_r, i_last_row);
  assign range.y_hi = clamp(hi_r, i_last_row);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      h_valid_r <= 1'b0;
    end else begin
      h_valid_r <= i_head;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_head) begin
      h_range_r <= range;
    end
  end

  // ==========================================================================
  // Items
  // ==========================================================================
  always_comb begin
    o_item = '0;
    if (h_valid_r) begin
      o_item.head  = 1'b1;
      o_item.range = h_range_r;
    end else begin
      o_item.seed = c_seed_r;
    end
  end

  assign o_item_valid = h_valid_r || (c_valid_r && c_send_r);
  assign o_idle       = !(a_valid_r || b_valid_r || c_valid_r || d_valid_r || h_valid_r);

  // ==========================================================================
  // Assertions
  // ==========================================================================
`ifndef SYNTHESIS
  a_head_alone :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_head |-> (o_idle && !i_op_valid))
  else $error("row header requested while columns are in flight");
  logic [COL_BITS-1:0] issued_col_r;

  always_ff @(posedge i_clk) begin
    if (i_op_valid) begin
      issued_col_r <= i_op_col;
    end
  end

  a_column_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (i_op_valid && !i_op_first) |-> (i_op_col == issued_col_r + 1'b1))
  else $error("column operations out of order");
  a_seed_after_first :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (i_op_valid && i_op_seed) |-> !i_op_first)
  else $error("seed requested for column 0");
  a_range_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_head |-> (lo_r <= hi_r))
  else $error("row range inverted");
`endif

endmodule
