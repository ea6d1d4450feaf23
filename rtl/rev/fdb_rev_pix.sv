// ============================================================================
// fdb_rev_pix.sv : output pixel positions and filtered code reads
// ============================================================================

module fdb_rev_pix
  import fdb_pkg::*;
  import fdb_rev_pkg::*;
#(
    parameter int INDEX = 0
) (
    input logic i_clk,
    input logic i_rst_n,

    input logic                      i_take,
    input logic     [    X_BITS-1:0] i_x,
    input logic                      i_cell_first,
    input rev_tag_t                  i_tag,
    input mseed_t                    i_seed,
    input logic                      i_seed_send,
    input logic                      i_row_valid,
    input logic                      i_lit,
    input logic     [    Y_BITS-1:0] i_lo,
    input logic     [    Y_BITS-1:0] i_top,
    input logic     [ZSLOT_BITS-1:0] i_zslot,
    input logic     [  DIM_BITS-1:0] i_width,
    input logic     [  DIM_BITS-1:0] i_height,
    input logic     [  ROW_BITS-1:0] i_base,

    output logic                   o_zr_en,
    output logic  [ZSLOT_BITS-1:0] o_zr_slot,
    output logic  [    X_BITS-1:0] o_zr_x,
    input  code_t                  i_zr_code,
    input  logic                   i_zr_tag,
    input  logic  [  ROW_BITS-1:0] i_zr_rows,
    input  logic  [  DIM_BITS-1:0] i_zr_cols,
    input  logic  [  ROW_BITS-1:0] i_zr_release,

    output logic o_mesh_drop,
    output logic o_mesh_drop_bank,

    output logic                  o_valid,
    output logic     [X_BITS-1:0] o_x,
    output code_t                 o_code,
    output rev_tag_t              o_tag,
    output logic                  o_cell_first,
    output logic                  o_seed_valid,
    output mseed_t                o_seed,
    output logic                  o_row_valid
);

  localparam int INT_BITS = MPOS_BITS - MESH_FRAC;  // signed pixel index
  localparam int OFF_BITS = Y_BITS + 1;

  typedef logic signed [INT_BITS-1:0] int_t;
  typedef logic signed [DIM_BITS:0] dim_t;
  typedef logic signed [OFF_BITS-1:0] off_t;

  // Fields that ride along to the evaluator
  typedef struct packed {
    logic              cell_first;
    logic [X_BITS-1:0] x;
    rev_tag_t          tag;
  } meta_t;

  // ==========================================================================
  // Stage 1: position along the cell
  // ==========================================================================
  // p of pixel k of a cell is seed + k * step, formed by adding the step
  // once a pixel. Every add is exact. The next position is added for both
  // a seed and the walk and then selected, because the cell's first pixel
  // is known late.
  logic  [REV_PIX_LAT:1] valid_r;
  meta_t                 meta_r    [REV_PIX_LAT];
  mpos_t                 px_r;
  mpos_t                 py_r;
  mpos_t                 px_next_r;
  mpos_t                 py_next_r;
  mpos_t                 dx_r;
  mpos_t                 dy_r;
  mpos_t                 px_cur;
  mpos_t                 py_cur;
  mpos_t                 dx_cur;
  mpos_t                 dy_cur;
  mpos_t                 px_seed_next;
  mpos_t                 py_seed_next;
  mpos_t                 px_walk_next;
  mpos_t                 py_walk_next;

  typedef struct packed {
    logic                  lit;
    logic [Y_BITS-1:0]     lo;
    logic [Y_BITS-1:0]     top;
    logic [ZSLOT_BITS-1:0] zslot;
  } row_t;

  row_t row1_r;
  row_t row2_r;
  row_t row3_r;

  assign px_cur = i_cell_first ? i_seed.x : px_next_r;
  assign py_cur = i_cell_first ? i_seed.y : py_next_r;
  assign dx_cur = i_cell_first ? i_seed.dx : dx_r;
  assign dy_cur = i_cell_first ? i_seed.dy : dy_r;

  // The sums are prefix adders because synthesis otherwise shares one ripple
  // chain between the seed and the walk, behind the cell's first-pixel select.
  logic [3:0][MPOS_BITS-1:0] sum_a;
  logic [3:0][MPOS_BITS-1:0] sum_b;
  logic [3:0][MPOS_BITS-1:0] sum;

  assign sum_a = {py_next_r, px_next_r, i_seed.y, i_seed.x};
  assign sum_b = {dy_r, dx_r, i_seed.dy, i_seed.dx};
  assign px_seed_next = sum[0];
  assign py_seed_next = sum[1];
  assign px_walk_next = sum[2];
  assign py_walk_next = sum[3];

  for (genvar k = 0; k < 4; k++) begin : g_sum
    fdb_add #(
        .WIDTH(MPOS_BITS)
    ) u_add (
        .i_a  (sum_a[k]),
        .i_b  (sum_b[k]),
        .i_cin(1'b0),
        .o_sum(sum[k])
    );
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= '0;
    end else begin
      valid_r <= {valid_r[REV_PIX_LAT-1:1], i_take};
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_take) begin
      px_r      <= px_cur;
      py_r      <= py_cur;
      px_next_r <= i_cell_first ? px_seed_next : px_walk_next;
      py_next_r <= i_cell_first ? py_seed_next : py_walk_next;
      dx_r      <= dx_cur;
      dy_r      <= dy_cur;
    end
    meta_r[0] <= '{cell_first: i_cell_first, x: i_x, tag: i_tag};
    row1_r    <= '{lit: i_lit, lo: i_lo, top: i_top, zslot: i_zslot};
  end

  // ==========================================================================
  // Stage 2: nearest pixel
  // ==========================================================================
  // round(v) = floor(v + 1/2) is the integer part plus the first fraction bit
  int_t rx_r;
  int_t ry_r;

  always_ff @(posedge i_clk) begin
    rx_r      <= int_t'(px_r >>> MESH_FRAC) + int_t'({1'b0, px_r[MESH_FRAC-1]});
    ry_r      <= int_t'(py_r >>> MESH_FRAC) + int_t'({1'b0, py_r[MESH_FRAC-1]});
    meta_r[1] <= meta_r[0];
    row2_r    <= row1_r;
  end

  // ==========================================================================
  // Stage 3: outside, held rows and ring offset
  // ==========================================================================
  logic              outside3_r;
  logic              held3_r;
  off_t              off3_r;
  logic [X_BITS-1:0] rx3_r;

  always_ff @(posedge i_clk) begin
    outside3_r <= !row2_r.lit || (rx_r < 0) || (dim_t'(rx_r) >= $signed(
        {1'b0, i_width}
    )) || (ry_r < 0) || (dim_t'(ry_r) >= $signed(
        {1'b0, i_height}
    ));
    held3_r <= (ry_r >= int_t'(row2_r.lo)) && (ry_r <= int_t'(row2_r.top));
    off3_r <= off_t'(ry_r) - off_t'(row2_r.lo);
    rx3_r <= X_BITS'(rx_r);
    row3_r <= row2_r;
    meta_r[2] <= meta_r[1];
  end

  // ==========================================================================
  // Stage 4: ring read
  // ==========================================================================
  // A held row lies less than ZROWS rows past lo, so one wrap gives its slot
  localparam int ZSUM_BITS = ZSLOT_BITS + 1;

  logic [ ZSUM_BITS-1:0] zsum;
  logic                  read3;
  logic                  drop3;
  logic                  zr_en_r;
  logic [ZSLOT_BITS-1:0] zr_slot_r;
  logic [    X_BITS-1:0] zr_x_r;
  logic                  drop_r;
  logic                  drop_bank_r;

  assign zsum  = ZSUM_BITS'(row3_r.zslot) + ZSUM_BITS'(off3_r);
  assign read3 = valid_r[3] && !outside3_r && held3_r;
  assign drop3 = valid_r[3] && !outside3_r && !held3_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      zr_en_r <= 1'b0;
      drop_r  <= 1'b0;
    end else begin
      zr_en_r <= read3;
      drop_r  <= drop3;
    end
  end

  always_ff @(posedge i_clk) begin
    zr_slot_r   <= (zsum >= ZSUM_BITS'(ZROWS)) ? ZSLOT_BITS'(zsum - ZSUM_BITS'(ZROWS))
                                                : ZSLOT_BITS'(zsum);
    zr_x_r <= rx3_r;
    drop_bank_r <= meta_r[2].tag.sel;
    meta_r[3] <= meta_r[2];
  end

  assign o_zr_en          = zr_en_r;
  assign o_zr_slot        = zr_slot_r;
  assign o_zr_x           = zr_x_r;
  assign o_mesh_drop      = drop_r && i_rst_n;
  assign o_mesh_drop_bank = drop_bank_r;

  // ==========================================================================
  // Ring latency and evaluator entry
  // ==========================================================================
  logic [REV_PIX_LAT:4] read_r;
  logic [REV_PIX_LAT:4] outside_r;

  always_ff @(posedge i_clk) begin
    read_r[4]    <= read3;
    outside_r[4] <= outside3_r;
    for (int stage = 5; stage <= REV_PIX_LAT; stage++) begin
      read_r[stage]    <= read_r[stage-1];
      outside_r[stage] <= outside_r[stage-1];
    end
    for (int stage = 4; stage < REV_PIX_LAT; stage++) begin
      meta_r[stage] <= meta_r[stage-1];
    end
  end

  // Seeds and row announcements keep their distance to the pixels. The seed
  // itself is held in the row control until its cell's first pixel, well
  // past its arrival here.
  logic [REV_PIX_LAT-1:0] seed_send_r;
  logic [REV_PIX_LAT-1:0] row_valid_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      seed_send_r <= '0;
      row_valid_r <= '0;
    end else begin
      seed_send_r <= {seed_send_r[REV_PIX_LAT-2:0], i_seed_send};
      row_valid_r <= {row_valid_r[REV_PIX_LAT-2:0], i_row_valid};
    end
  end

  always_comb begin
    o_tag         = meta_r[REV_PIX_LAT-1].tag;
    o_tag.outside = outside_r[REV_PIX_LAT];
    o_tag.strip   = read_r[REV_PIX_LAT] && i_zr_tag;
  end

  assign o_valid      = valid_r[REV_PIX_LAT];
  assign o_x          = meta_r[REV_PIX_LAT-1].x;
  assign o_cell_first = meta_r[REV_PIX_LAT-1].cell_first;
  assign o_code       = read_r[REV_PIX_LAT] ? i_zr_code : '0;
  assign o_seed_valid = seed_send_r[REV_PIX_LAT-1];
  assign o_seed       = i_seed;
  assign o_row_valid  = row_valid_r[REV_PIX_LAT-1];

  // ==========================================================================
  // Assertions
  // ==========================================================================
`ifndef SYNTHESIS
  // Running rows of the read, checked against the ring's held rows
  logic [ROW_BITS-1:0] read_row;
  logic [ROW_BITS-1:0] lo_row;
  logic [ROW_BITS-1:0] top_row;
  logic                held_ok;
  off_t                off4_r;
  logic [  Y_BITS-1:0] lo4_r;
  logic [  Y_BITS-1:0] top4_r;
  logic                lit4_r;

  always_ff @(posedge i_clk) begin
    off4_r <= off3_r;
    lit4_r <= row3_r.lit;
    lo4_r  <= row3_r.lo;
    top4_r <= row3_r.top;
  end

  assign lo_row = i_base + ROW_BITS'(lo4_r);
  assign top_row = i_base + ROW_BITS'(top4_r);
  assign read_row = lo_row + ROW_BITS'($signed(off4_r));
  assign held_ok = lit4_r && ($signed(
      read_row - lo_row
  ) >= 0) && ($signed(
      top_row - read_row
  ) >= 0) && (($signed(
      i_zr_rows - read_row
  ) > 0) || ((i_zr_rows == read_row) && (DIM_BITS'(o_zr_x) < i_zr_cols))) && ($signed(
      lo_row - i_zr_release
  ) >= 0);

  initial begin
    assert (REV_PIX_LAT >= 5)
    else $error("ring read latency shorter than its stages");
    assert (MPOS_BITS > MESH_FRAC + Y_BITS)
    else $error("mesh position too narrow");
  end

  a_ring_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_zr_en |-> held_ok)
  else $error("rev %0d: ring read of a row not held", INDEX);
  a_ring_slot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_zr_en |-> (int'(o_zr_slot) < ZROWS))
  else $error("rev %0d: ring slot out of range", INDEX);
  a_drop_read :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(o_zr_en && o_mesh_drop))
  else $error("rev %0d: dropped pixel reads the ring", INDEX);
  a_seed_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (|seed_send_r[REV_PIX_LAT-1:1]) |-> $stable(
      i_seed
  ))
  else $error("rev %0d: seed changed before it reached the evaluator", INDEX);
  a_outside_code :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (o_valid && o_tag.outside) |-> (o_code == '0))
  else $error("rev %0d: outside pixel carries a code", INDEX);
`endif

endmodule
