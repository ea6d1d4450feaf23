// ============================================================================
// fdb_back_pkg.sv : internal types of the back-end units
// ============================================================================

package fdb_back_pkg;

  import fdb_pkg::*;

  // ==========================================================================
  // Write engine
  // ==========================================================================
  localparam int BURST_LEN_BITS = $clog2(BURST_BEATS);

  // One buffered burst, from the packer of an eye to the address channel
  typedef struct packed {
    logic                      chroma;
    logic [BURST_LEN_BITS-1:0] len;
    logic [AXI_ADDR_BITS-1:0]  addr;
    logic [DIM_BITS-1:0]       row;
    logic [SEQ_BITS-1:0]       seq;
    logic                      row_end;
    logic                      frame_end;
  } burst_t;

  // One burst waiting for its data beats
  typedef struct packed {
    logic                      eye;
    logic                      chroma;
    logic [BURST_LEN_BITS-1:0] len;
  } wbeat_t;

  // One burst waiting for its response
  typedef struct packed {
    logic                eye;
    logic [DIM_BITS-1:0] row;
    logic [SEQ_BITS-1:0] seq;
    logic                row_end;
    logic                frame_end;
  } bresp_t;

  // ==========================================================================
  // Hole filler
  // ==========================================================================
  localparam int FILL_CANDS = 4;  // left, right, up, down
  localparam int FILL_DIST_BITS = 3;  // candidate distance 1..4
  localparam int FILL_WEIGHT_BITS = 9;
  localparam int FILL_SUM_BITS = 11;
  localparam int FILL_RS_BITS = 21;
  localparam int FILL_RS_SHIFT = 20;
  localparam int FILL_INTERP_LAT = 10;
  localparam int FILL_SLOTS = 4;
  localparam int FILL_SLOT_BITS = 2;

  // Run table record of a luma run, written when the run ends
  typedef struct packed {
    logic            has_right;
    logic [X_BITS:0] len;
    pix_t            y;
    qdepth_t         q;
  } yrun_t;

  // Run table record of a chroma run
  typedef struct packed {
    logic              has_right;
    logic [X_BITS-1:0] len;
    pix_t              cb;
    pix_t              cr;
    qdepth_t           q;
  } crun_t;

  // Run border, luma and chroma
  typedef struct packed {
    pix_t    y;
    qdepth_t q;
  } yfill_t;

  typedef struct packed {
    pix_t    cb;
    pix_t    cr;
    qdepth_t q;
  } cfill_t;

  // Filled row above, black at outside pixels
  typedef struct packed {
    logic    outside;
    pix_t    y;
    qdepth_t q;
  } yabove_t;

  typedef struct packed {
    logic    outside;
    pix_t    cb;
    pix_t    cr;
    qdepth_t q;
  } cabove_t;

endpackage
