// ============================================================================
// fdb_rev_strip_fv.sv : strips of a reverse warper's held window
// ============================================================================

module fdb_rev_strip_fv
  import fdb_pkg::*;
  import fdb_rev_pkg::*;
(
    input logic i_clk,

    input logic [       DIM_BITS-1:0] i_height,
    input logic [STRIP_LOG2_BITS-1:0] i_log2,
    input logic [         Y_BITS-1:0] i_lo,
    input logic [         Y_BITS-1:0] i_top
);

  // ==========================================================================
  // Window of a row that holds rows lo to top
  // ==========================================================================
  // The strip count is the job's, max(1, H >> log2), with log2 = Y_BITS when
  // strips are off.
  logic [      DIM_BITS-1:0] frame_strips;
  logic [STRIP_IDX_BITS-1:0] strips;
  logic [        Y_BITS-1:0] first;
  logic [        Y_BITS-1:0] last;
  logic [STRIP_IDX_BITS-1:0] strip_lo;
  logic [STRIP_IDX_BITS-1:0] strip_hi;
  logic                      frame_ok;
  logic                      held_ok;
  logic                      pair;

  assign frame_strips = i_height >> i_log2;
  assign strips = (frame_strips == '0) ? STRIP_IDX_BITS'(1) : STRIP_IDX_BITS'(frame_strips);
  assign first = window_first(i_lo);
  assign last = window_last(i_top, i_height);
  assign strip_lo = window_strip(first, i_log2, strips);
  assign strip_hi = window_strip(last, i_log2, strips);

  assign frame_ok = (i_height >= DIM_BITS'(2)) && (i_height <= DIM_BITS'(MAX_HEIGHT)) && !i_height[0]
                    && (i_log2 >= STRIP_LOG2_BITS'(STRIP_MIN_LOG2))
                    && (i_log2 <= STRIP_LOG2_BITS'(Y_BITS));
  assign held_ok = (DIM_BITS'(i_lo) < i_height) && (DIM_BITS'(i_top) < i_height) && (i_top >= i_lo)
                   && (DIM_BITS'(i_top) <= DIM_BITS'(i_lo) + DIM_BITS'(ZROWS - 1));
  assign pair = (strip_hi >= strip_lo) && (strip_hi - strip_lo <= STRIP_IDX_BITS'(1))
                && (strip_hi < strips);

  // ==========================================================================
  // Properties
  // ==========================================================================
`ifdef FORMAL
  // The rule has no state, so it is proved as an immediate assertion
  always_comb begin
    assume (frame_ok);
    assume (held_ok);
    p_strip_pair : assert (pair);
  end
`else
  p_strip_pair :
  assert property (@(posedge i_clk) (frame_ok && held_ok) |-> pair)
  else
    $error(
        "strip: rows %0d to %0d of a %0d-row frame meet strips %0d to %0d at log2 %0d",
        $sampled(
            first
        ),
        $sampled(
            last
        ),
        $sampled(
            i_height
        ),
        $sampled(
            strip_lo
        ),
        $sampled(
            strip_hi
        ),
        $sampled(
            i_log2
        )
    );
`endif

endmodule
