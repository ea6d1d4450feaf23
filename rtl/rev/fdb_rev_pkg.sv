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
  localparam int REV_PIX_LAT = 4 + ZRING_LAT;  // walk to evaluator entry

  // ==========================================================================
  // Reader port of the texture band
  // ==========================================================================
  localparam int TEX_HALF_BITS = WORD_IDX_BITS - 1;
  localparam int TEX_LADDR_BITS = TEX_SLOT_BITS - 1 + TEX_HALF_BITS;
  localparam int TEX_CADDR_BITS = TEX_CSLOT_BITS - 1 + TEX_HALF_BITS;

  typedef logic [1:0][1:0] tex_banks_t;  // [row parity][word parity]

  // Row 0 and word 0 of a footprint are the top row and the word of the left
  // column. Row 1 may name the same slot as row 0, and the word after the
  // left column is always fetched, whether the right column uses it or not.
  //
  // The bank fields repeat the footprint as one read enable and address per
  // bank. Each is a register of its own in the sender, so that no register
  // drives the address pins of more than one bank.
  typedef struct packed {
    logic                                lvalid;
    logic [TEX_SLOT_BITS-1:0]            lslot0;
    logic [TEX_SLOT_BITS-1:0]            lslot1;
    logic [WORD_IDX_BITS-1:0]            lword;
    logic                                cvalid;
    logic [TEX_CSLOT_BITS-1:0]           cslot0;
    logic [TEX_CSLOT_BITS-1:0]           cslot1;
    logic [WORD_IDX_BITS-1:0]            cword;
    tex_banks_t                          lren;
    logic [1:0][1:0][TEX_LADDR_BITS-1:0] laddr;
    tex_banks_t                          cren;
    logic [1:0][1:0][TEX_CADDR_BITS-1:0] caddr;
  } tex_req_t;

  typedef struct packed {
    logic [1:0][1:0][TWORD_BITS-1:0] luma;    // [row][word]
    logic [1:0][1:0][TWORD_BITS-1:0] chroma;  // [row][word], Cb and Cr interleaved
  } tex_rsp_t;

  // Oldest running luma and CbCr rows that a reader still needs
  typedef struct packed {
    logic [ROW_BITS-1:0]  lrow;
    logic [CROW_BITS-1:0] crow;
  } tex_need_t;

  // ==========================================================================
  // Sideband carried through the evaluator
  // ==========================================================================
  // The evaluator selects the strip of a pixel by bit 0, so strip stays last
  typedef struct packed {
    logic sel;         // table bank of the frame
    logic row_last;
    logic frame_last;
    logic outside;     // round(p) outside the eye view
    logic strip;       // tag of the pixel's code, 0 for a hole
  } rev_tag_t;

  // ==========================================================================
  // Texture window of one output row
  // ==========================================================================
  // Offsets count from the row's oldest held pinhole row lo (luma) and from
  // CbCr row lo / 2. A row that goes back above released rows has an empty
  // window, and then lhi may be negative.
  localparam int WIN_BITS = Y_BITS + 2;

  typedef logic signed [WIN_BITS-1:0] win_off_t;

  typedef struct packed {
    logic [Y_BITS-1:0]              lo;
    logic [TEX_SLOT_BITS-1:0]       lslot;  // slot of luma row lo
    logic [TEX_CSLOT_BITS-1:0]      cslot;  // slot of CbCr row lo / 2
    win_off_t                       lhi;    // last luma row
    win_off_t                       clo;    // first CbCr row
    win_off_t                       chi;    // last CbCr row
    logic [1:0][STRIP_RUN_BITS-1:0] run;    // running strip by tag
    logic [1:0]                     tags;   // tags of the row's strips
  } rev_win_t;

  localparam int REV_TAG_BITS = $bits(rev_tag_t);

  // ==========================================================================
  // Strips of a held window
  // ==========================================================================
  // The codes of a row that holds rows lo to top come from rows lo - BAND - 1
  // to top + BAND + 1 of the frame, clamped to it. Their strips follow from
  // the strip size and count of the frame.
  function automatic logic [Y_BITS-1:0] window_first(input logic [Y_BITS-1:0] lo);
    return (lo < Y_BITS'(BAND + 1)) ? '0 : lo - Y_BITS'(BAND + 1);
  endfunction

  function automatic logic [Y_BITS-1:0] window_last(input logic [Y_BITS-1:0] top,
                                                    input logic [DIM_BITS-1:0] height);
    logic [DIM_BITS:0] reach;
    reach = (DIM_BITS + 1)'(top) + (DIM_BITS + 1)'(BAND + 1);
    return (reach >= (DIM_BITS + 1)'(height)) ? Y_BITS'(height - 1'b1) : Y_BITS'(reach);
  endfunction

  function automatic logic [STRIP_IDX_BITS-1:0] window_strip(
      input logic [Y_BITS-1:0] row, input logic [STRIP_LOG2_BITS-1:0] log2,
      input logic [STRIP_IDX_BITS-1:0] strips);
    logic [Y_BITS-1:0] index;
    index = row >> log2;
    return (index >= Y_BITS'(strips)) ? strips - 1'b1 : STRIP_IDX_BITS'(index);
  endfunction

  // ==========================================================================
  // Bank addresses of a footprint
  // ==========================================================================
  // The bank of even words serves the left word or the word after it, and
  // past the last word of a row its index wraps to 0, which no column uses.
  // A bank holds the slot pair of its row parity. The parity of the second
  // slot is not read, because it is the other parity or the same slot.
  function automatic logic [TEX_HALF_BITS-1:0] tex_half(input logic [WORD_IDX_BITS-1:0] word,
                                                        input logic word_par);
    return word[WORD_IDX_BITS-1:1] + TEX_HALF_BITS'(!word_par && word[0]);
  endfunction

  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [TEX_LADDR_BITS-1:0] tex_laddr(
      input logic [TEX_SLOT_BITS-1:0] slot0, input logic [TEX_SLOT_BITS-1:0] slot1,
      input logic [WORD_IDX_BITS-1:0] word, input logic row_par, input logic word_par);
    logic [TEX_SLOT_BITS-2:0] pair;
    pair = (slot0[0] == row_par) ? slot0[TEX_SLOT_BITS-1:1] : slot1[TEX_SLOT_BITS-1:1];
    return {pair, tex_half(word, word_par)};
  endfunction

  function automatic logic [TEX_CADDR_BITS-1:0] tex_caddr(
      input logic [TEX_CSLOT_BITS-1:0] slot0, input logic [TEX_CSLOT_BITS-1:0] slot1,
      input logic [WORD_IDX_BITS-1:0] word, input logic row_par, input logic word_par);
    logic [TEX_CSLOT_BITS-2:0] pair;
    pair = (slot0[0] == row_par) ? slot0[TEX_CSLOT_BITS-1:1] : slot1[TEX_CSLOT_BITS-1:1];
    return {pair, tex_half(word, word_par)};
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

endpackage
/* verilator lint_on UNUSEDPARAM */
