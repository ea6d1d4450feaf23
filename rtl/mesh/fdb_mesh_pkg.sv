// ============================================================================
// fdb_mesh_pkg.sv : mesh unit knot and column formats
// ============================================================================

// The package serves every mesh stage, and each uses only some
/* verilator lint_off UNUSEDPARAM */
package fdb_mesh_pkg;

  import fdb_pkg::*;

  // ==========================================================================
  // Knot buffer
  // ==========================================================================
  localparam int KNOTS_PER_BEAT = AXI_DATA_BITS / (8 * KNOT_BYTES);
  localparam int KNOT_WORDS = (MESH_KNOTS_MAX + KNOTS_PER_BEAT - 1) / KNOTS_PER_BEAT;
  localparam int KNOT_DEPTH = KNOT_SLOTS * KNOT_WORDS;
  localparam int KADDR_BITS = $clog2(KNOT_DEPTH);
  localparam int LANE_BITS = $clog2(KNOTS_PER_BEAT);
  localparam int COL_BITS = $clog2(MESH_KNOTS_MAX);
  localparam int KROW_BITS = $clog2(MESH_KROWS_MAX + 1);
  localparam int AVAIL_BITS = $clog2(KNOT_SLOTS + 1);

  typedef logic signed [KNOT_BITS-1:0] kcoord_t;

  typedef struct packed {
    kcoord_t x;
    kcoord_t y;
  } knot_t;

  typedef knot_t [KNOTS_PER_BEAT-1:0] kword_t;

  // ==========================================================================
  // Knot column state
  // ==========================================================================
  // Column values carry CELL_LOG2 fraction bits more than a knot and the
  // step down a cell row is the difference of two knots.
  localparam int PCOL_BITS = KNOT_BITS + CELL_LOG2;
  localparam int STEP_BITS = KNOT_BITS + 1;
  localparam int PCOL_FRAC = KNOT_FRAC + CELL_LOG2;
  localparam int RND_BITS = PCOL_BITS - PCOL_FRAC + 1;

  typedef logic signed [PCOL_BITS-1:0] pcol_t;
  typedef logic signed [STEP_BITS-1:0] step_t;
  typedef logic signed [RND_BITS-1:0] rnd_t;

  typedef struct packed {
    pcol_t px;
    pcol_t py;
    step_t dx;
    step_t dy;
  } col_t;

  // ==========================================================================
  // Item FIFOs and checks
  // ==========================================================================
  localparam int MESH_FIFO_DEPTH = 8;
  localparam int MCREDIT_BITS = $clog2(MESH_FIFO_DEPTH + 1);
  localparam int PACE_BITS = Y_BITS + X_BITS + 4;

  typedef logic signed [PACE_BITS-1:0] pace_t;

endpackage
