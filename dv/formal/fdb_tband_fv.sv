// ============================================================================
// fdb_tband_fv.sv : texture band footprints against a watched word
// ============================================================================

module fdb_tband_fv
  import fdb_pkg::*;
  import fdb_rev_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input logic                      i_tex_wvalid,
    input tex_wr_t                   i_tex_wr,
    input tex_req_t  [          1:0] i_req,
    input tex_need_t [          1:0] i_need,
    input logic      [ ROW_BITS-1:0] i_tex_rows,
    input logic      [CROW_BITS-1:0] i_tex_crows,

    // Watched luma and CbCr words, taken in reset
    input logic [ TEX_SLOT_BITS-1:0] i_lslot,
    input logic [ WORD_IDX_BITS-1:0] i_lword,
    input logic [TEX_CSLOT_BITS-1:0] i_cslot,
    input logic [ WORD_IDX_BITS-1:0] i_cword
);

  // The banks store every bit of a word alike, so the model keeps the top
  // CHECK_BITS of each watched word only. The proof tools then drop the
  // other bits, which keeps the proof fast.
  localparam int CHECK_BITS = 8;

  typedef logic [CHECK_BITS-1:0] word_t;
  typedef logic [1:0][1:0] mask_t;

  // ==========================================================================
  // Design under test
  // ==========================================================================
  tex_rsp_t [1:0] rsp;

  // Outputs that no property reads
  /* verilator lint_off UNUSEDSIGNAL */
  logic [ROW_BITS-1:0] lfree;
  logic [CROW_BITS-1:0] cfree;
  logic [ROW_BITS-1:0] rows;
  logic [CROW_BITS-1:0] crows;
  /* verilator lint_on UNUSEDSIGNAL */

  fdb_tband u_dut (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_tex_wvalid(i_tex_wvalid),
      .i_tex_wr    (i_tex_wr),
      .i_tex_rows  (i_tex_rows),
      .i_tex_crows (i_tex_crows),
      .o_lfree     (lfree),
      .o_cfree     (cfree),
      .o_rows      (rows),
      .o_crows     (crows),
      .i_req       (i_req),
      .o_rsp       (rsp),
      .i_need      (i_need)
  );

  // ==========================================================================
  // Watched words
  // ==========================================================================
  logic [ TEX_SLOT_BITS-1:0] lslot_r;
  logic [ WORD_IDX_BITS-1:0] lword_r;
  logic [TEX_CSLOT_BITS-1:0] cslot_r;
  logic [ WORD_IDX_BITS-1:0] cword_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      lslot_r <= i_lslot;
      lword_r <= i_lword;
      cslot_r <= i_cslot;
      cword_r <= i_cword;
    end
  end

  // ==========================================================================
  // Band model
  // ==========================================================================
  // A word accepted at the port reaches the banks one cycle later, unless
  // reset is asserted in that cycle. The model follows each watched word
  // from its first write after reset.
  logic    pend_valid_r;
  tex_wr_t pend_r;
  logic    land;
  logic    lknown_r;
  logic    cknown_r;
  word_t   lword_data_r;
  word_t   cword_data_r;

  assign land = i_rst_n && pend_valid_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pend_valid_r <= 1'b0;
    end else begin
      pend_valid_r <= i_tex_wvalid;
    end
    if (i_tex_wvalid) begin
      pend_r <= i_tex_wr;
    end
  end

  logic lwatch_land;
  logic cwatch_land;

  assign lwatch_land = land && !pend_r.chroma && pend_r.slot == lslot_r && pend_r.word == lword_r;
  assign cwatch_land = land && pend_r.chroma && pend_r.slot == TEX_SLOT_BITS'(cslot_r)
                    && pend_r.word == cword_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      lknown_r <= 1'b0;
      cknown_r <= 1'b0;
    end else begin
      lknown_r <= lknown_r || lwatch_land;
      cknown_r <= cknown_r || cwatch_land;
    end
    if (lwatch_land) begin
      lword_data_r <= pend_r.data[TWORD_BITS-1-:CHECK_BITS];
    end
    if (cwatch_land) begin
      cword_data_r <= pend_r.data[TWORD_BITS-1-:CHECK_BITS];
    end
  end

  // ==========================================================================
  // Footprint checks
  // ==========================================================================
  // A footprint covers the watched word at [row][column] when that row names
  // its slot and the column names its word. The right column is checked only
  // inside the row, because the word after the last one is not used.
  function automatic logic covers(input logic [WORD_IDX_BITS-1:0] left,
                                  input logic [WORD_IDX_BITS-1:0] watched, input int column);
    if (column == 0) begin
      return left == watched;
    end
    return watched != '0 && left == watched - 1'b1;
  endfunction

  mask_t [1:0] lhit;
  mask_t [1:0] chit;

  always_comb begin
    for (int reader = 0; reader < 2; reader++) begin
      for (int row = 0; row < 2; row++) begin
        for (int column = 0; column < 2; column++) begin
          lhit[reader][row][column] = i_rst_n && i_req[reader].lvalid && lknown_r
              && ((row == 0) ? i_req[reader].lslot0 : i_req[reader].lslot1) == lslot_r
              && covers(i_req[reader].lword, lword_r, column);
          chit[reader][row][column] = i_rst_n && i_req[reader].cvalid && cknown_r
              && ((row == 0) ? i_req[reader].cslot0 : i_req[reader].cslot1) == cslot_r
              && covers(i_req[reader].cword, cword_r, column);
        end
      end
    end
  end

  // ==========================================================================
  // Bank addresses
  // ==========================================================================
  // Each bank of a reader is read at the footprint row of its row parity, or
  // at row 1 when both rows name one slot, and at whichever of the left word
  // and the word after it has its word parity.
  typedef logic [1:0][1:0][TEX_LADDR_BITS-1:0] laddr_t;
  typedef logic [1:0][1:0][TEX_CADDR_BITS-1:0] caddr_t;

  function automatic logic [TEX_HALF_BITS-1:0] bank_half(input logic [WORD_IDX_BITS-1:0] left,
                                                         input int word_par);
    logic [WORD_IDX_BITS-1:0] word;
    word = (int'(left[0]) == word_par) ? left : left + 1'b1;
    return word[WORD_IDX_BITS-1:1];
  endfunction

  laddr_t [1:0] laddr_exp;
  caddr_t [1:0] caddr_exp;

  always_comb begin
    for (int reader = 0; reader < 2; reader++) begin
      for (int row_par = 0; row_par < 2; row_par++) begin
        for (int word_par = 0; word_par < 2; word_par++) begin
          laddr_exp[reader][row_par][word_par] = {
            (int'(i_req[reader].lslot0[0]) == row_par) ?
                i_req[reader].lslot0[TEX_SLOT_BITS-1:1] : i_req[reader].lslot1[TEX_SLOT_BITS-1:1],
            bank_half(i_req[reader].lword, word_par)
          };
          caddr_exp[reader][row_par][word_par] = {
            (int'(i_req[reader].cslot0[0]) == row_par) ?
                i_req[reader].cslot0[TEX_CSLOT_BITS-1:1] : i_req[reader].cslot1[TEX_CSLOT_BITS-1:1],
            bank_half(i_req[reader].cword, word_par)
          };
        end
      end
    end
  end

  // ==========================================================================
  // Properties
  // ==========================================================================
`ifdef FORMAL
  fdb_fv_start u_start (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n)
  );

  // Requests and writes stay in the rings, the two rows of a footprint are
  // one row or two rows of opposite parity, and the bank fields follow the
  // footprint.
  always_comb begin
    assume (int'(lslot_r) < TEX_ROWS && int'(cslot_r) < TEX_CROWS);
    if (i_rst_n && i_tex_wvalid) begin
      assume (int'(i_tex_wr.slot) < (i_tex_wr.chroma ? TEX_CROWS : TEX_ROWS));
    end
    for (int reader = 0; reader < 2; reader++) begin
      assume (i_req[reader].lren == {4{i_req[reader].lvalid}});
      assume (i_req[reader].cren == {4{i_req[reader].cvalid}});
      if (i_rst_n && i_req[reader].lvalid) begin
        assume (int'(i_req[reader].lslot0) < TEX_ROWS && int'(i_req[reader].lslot1) < TEX_ROWS);
        assume (i_req[reader].lslot0 == i_req[reader].lslot1
                || i_req[reader].lslot0[0] != i_req[reader].lslot1[0]);
      end
      if (i_rst_n && i_req[reader].cvalid) begin
        assume (int'(i_req[reader].cslot0) < TEX_CROWS && int'(i_req[reader].cslot1) < TEX_CROWS);
        assume (i_req[reader].cslot0 == i_req[reader].cslot1
                || i_req[reader].cslot0[0] != i_req[reader].cslot1[0]);
      end
      assume (i_req[reader].laddr == laddr_exp[reader]);
      assume (i_req[reader].caddr == caddr_exp[reader]);
    end
  end

  // The reverse warper forms the bank fields with the package functions
  for (genvar reader = 0; reader < 2; reader++) begin : g_addr
    for (genvar row_par = 0; row_par < 2; row_par++) begin : g_row
      for (genvar word_par = 0; word_par < 2; word_par++) begin : g_word
        always_comb begin
          p_luma_addr :
          assert (tex_laddr(
              i_req[reader].lslot0,
              i_req[reader].lslot1,
              i_req[reader].lword,
              1'(row_par),
              1'(word_par)
          ) == laddr_exp[reader][row_par][word_par]);
          p_chroma_addr :
          assert (tex_caddr(
              i_req[reader].cslot0,
              i_req[reader].cslot1,
              i_req[reader].cword,
              1'(row_par),
              1'(word_par)
          ) == caddr_exp[reader][row_par][word_par]);
        end
      end
    end
  end

  // Footprint checks two cycles after the request
  mask_t [1:0] lhit1_r;
  mask_t [1:0] chit1_r;
  mask_t [1:0] lhit2_r;
  mask_t [1:0] chit2_r;
  word_t       lexp1_r;
  word_t       cexp1_r;
  word_t       lexp2_r;
  word_t       cexp2_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      lhit1_r <= '0;
      chit1_r <= '0;
      lhit2_r <= '0;
      chit2_r <= '0;
    end else begin
      lhit1_r <= lhit;
      chit1_r <= chit;
      lhit2_r <= lhit1_r;
      chit2_r <= chit1_r;
    end
    lexp1_r <= lword_data_r;
    cexp1_r <= cword_data_r;
    lexp2_r <= lexp1_r;
    cexp2_r <= cexp1_r;
  end

  // The watched word in every bank copy
  for (genvar reader = 0; reader < 2; reader++) begin : g_copy
    for (genvar row_par = 0; row_par < 2; row_par++) begin : g_row
      for (genvar word_par = 0; word_par < 2; word_par++) begin : g_word
        always_comb begin
          if (i_rst_n && lknown_r && lslot_r[0] == 1'(row_par) && lword_r[0] == 1'(word_par)) begin
            l_luma_bank :
            assert (u_dut.g_reader[reader].g_row[row_par].g_word[word_par].u_luma.g_flops.mem_r[
                {lslot_r[TEX_SLOT_BITS-1:1], lword_r[WORD_IDX_BITS-1:1]}][TWORD_BITS-1-:CHECK_BITS]
                == lword_data_r);
          end
          if (i_rst_n && cknown_r && cslot_r[0] == 1'(row_par) && cword_r[0] == 1'(word_par)) begin
            l_chroma_bank :
            assert (u_dut.g_reader[reader].g_row[row_par].g_word[word_par].u_chroma.g_flops.mem_r[
                {cslot_r[TEX_CSLOT_BITS-1:1], cword_r[WORD_IDX_BITS-1:1]}][TWORD_BITS-1-:CHECK_BITS]
                == cword_data_r);
          end
        end
      end
    end
  end

  for (genvar reader = 0; reader < 2; reader++) begin : g_check
    for (genvar row = 0; row < 2; row++) begin : g_row
      for (genvar column = 0; column < 2; column++) begin : g_column
        always_comb begin
          if (i_rst_n && lhit2_r[reader][row][column]) begin
            p_luma_word :
            assert (rsp[reader].luma[row][column][TWORD_BITS-1-:CHECK_BITS] == lexp2_r);
          end
          if (i_rst_n && chit2_r[reader][row][column]) begin
            p_chroma_word :
            assert (rsp[reader].chroma[row][column][TWORD_BITS-1-:CHECK_BITS] == cexp2_r);
          end
        end
      end
    end
  end
`else
  for (genvar reader = 0; reader < 2; reader++) begin : g_addr
    p_luma_addr :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_req[reader].lvalid |-> i_req[reader].laddr == laddr_exp[reader])
    else $error("texture band: reader %0d luma bank addresses wrong", reader);
    p_chroma_addr :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_req[reader].cvalid |-> i_req[reader].caddr == caddr_exp[reader])
    else $error("texture band: reader %0d CbCr bank addresses wrong", reader);
  end

  for (genvar reader = 0; reader < 2; reader++) begin : g_check
    for (genvar row = 0; row < 2; row++) begin : g_row
      for (genvar column = 0; column < 2; column++) begin : g_column
        p_luma_word :
        assert property (@(posedge i_clk) disable iff (!i_rst_n)
          lhit[reader][row][column] |-> ##TBAND_LAT
              rsp[reader].luma[row][column][TWORD_BITS-1-:CHECK_BITS]
                  == $past(
            lword_data_r, TBAND_LAT
        ))
        else $error("texture band: reader %0d luma [%0d][%0d] wrong", reader, row, column);
        p_chroma_word :
        assert property (@(posedge i_clk) disable iff (!i_rst_n)
          chit[reader][row][column] |-> ##TBAND_LAT
              rsp[reader].chroma[row][column][TWORD_BITS-1-:CHECK_BITS]
                  == $past(
            cword_data_r, TBAND_LAT
        ))
        else $error("texture band: reader %0d CbCr [%0d][%0d] wrong", reader, row, column);
      end
    end
  end
`endif

endmodule
