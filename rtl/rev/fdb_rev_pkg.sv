// ============================================================================
// fdb_rev_pkg.sv : texture band reader interface and latencies
// ============================================================================

// The package serves the band and every warper stage, and each uses only some
/* verilator lint_off UNUSEDPARAM */
package fdb_rev_pkg;

  import fdb_pkg::*;

  // ==========================================================================
  // Latencies
  // ==========================================================================
  localparam int TBAND_LAT = 2;  // request register to footprint words
  localparam int REV_ADDR_LAT = 5;  // evaluator output to request register
  localparam int REV_INTERP_LAT = 3;  // footprint words to samples
  localparam int REV_Q_LAT = 22;  // evaluator output to eye inverse depth
  localparam int REV_FIFO_DEPTH = 64;

  // ==========================================================================
  // Reader port of the texture band
  // ==========================================================================
  // Row 0 and word 0 of a footprint are the top row and the word of the left
  // column. Row 1 may name the same slot as row 0, and the word after the
  // left column is always fetched, whether the right column uses it or not.
  typedef struct packed {
    logic                      lvalid;
    logic [TEX_SLOT_BITS-1:0]  lslot0;
    logic [TEX_SLOT_BITS-1:0]  lslot1;
    logic [WORD_IDX_BITS-1:0]  lword;
    logic                      cvalid;
    logic [TEX_CSLOT_BITS-1:0] cslot0;
    logic [TEX_CSLOT_BITS-1:0] cslot1;
    logic [WORD_IDX_BITS-1:0]  cword;
  } tex_req_t;

  typedef struct packed {
    logic [1:0][1:0][TWORD_BITS-1:0] luma;    // [row][word]
    logic [1:0][1:0][TWORD_BITS-1:0] chroma;  // [row][word], Cb and Cr interleaved
  } tex_rsp_t;

  // Oldest running luma and CbCr rows that a reader still needs
  typedef struct packed {
    logic [ROW_BITS-1:0] lrow;
    logic [ROW_BITS-1:0] crow;
  } tex_need_t;

  // ==========================================================================
  // Sideband carried through the evaluator
  // ==========================================================================
  typedef struct packed {
    logic                      sel;         // table bank of the frame
    logic                      row_last;
    logic                      frame_last;
    logic [TEX_SLOT_BITS-1:0]  lslot;       // slot of the eye row's own luma row
    logic [TEX_CSLOT_BITS-1:0] cslot;       // slot of CbCr row t/2
  } rev_tag_t;

  localparam int REV_TAG_BITS = $bits(rev_tag_t);

endpackage
/* verilator lint_on UNUSEDPARAM */
