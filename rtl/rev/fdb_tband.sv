// ============================================================================
// fdb_tband.sv : texture band of one reference
// ============================================================================

module fdb_tband
  import fdb_pkg::*;
  import fdb_rev_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input  logic                    i_tex_wvalid,
    input  tex_wr_t                 i_tex_wr,
    input  logic    [ ROW_BITS-1:0] i_tex_rows,
    input  logic    [CROW_BITS-1:0] i_tex_crows,
    output logic    [ ROW_BITS-1:0] o_lfree,
    output logic    [CROW_BITS-1:0] o_cfree,

    output logic      [ ROW_BITS-1:0] o_rows,
    output logic      [CROW_BITS-1:0] o_crows,
    input  tex_req_t  [          1:0] i_req,
    output tex_rsp_t  [          1:0] o_rsp,
    input  tex_need_t [          1:0] i_need
);

  localparam int LDEPTH = (TEX_ROWS / 2) << TEX_HALF_BITS;
  localparam int CDEPTH = (TEX_CROWS / 2) << TEX_HALF_BITS;

  // ==========================================================================
  // Write port
  // ==========================================================================
  // The RAM write enables also take the reset, because wvalid_r keeps its
  // start state until the first edge in reset, and a stray write address can
  // lie past the end of a ring that is not a power of two deep.
  logic    wvalid_r;
  tex_wr_t wr_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wvalid_r <= 1'b0;
    end else begin
      wvalid_r <= i_tex_wvalid;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_tex_wvalid) begin
      wr_r <= i_tex_wr;
    end
  end

  logic [TEX_LADDR_BITS-1:0] lwaddr;
  logic [TEX_CADDR_BITS-1:0] cwaddr;

  assign lwaddr = {wr_r.slot[TEX_SLOT_BITS-1:1], wr_r.word[WORD_IDX_BITS-1:1]};
  assign cwaddr = {wr_r.slot[TEX_CSLOT_BITS-1:1], wr_r.word[WORD_IDX_BITS-1:1]};

  // ==========================================================================
  // Row counts toward the readers
  // ==========================================================================
  // The counts pass two registers so that a row is announced only after its
  // last word, which itself waits one register, has reached the RAM.
  logic [ ROW_BITS-1:0] rows_r;
  logic [CROW_BITS-1:0] crows_r;
  logic [ ROW_BITS-1:0] rows_out_r;
  logic [CROW_BITS-1:0] crows_out_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rows_r      <= '0;
      crows_r     <= '0;
      rows_out_r  <= '0;
      crows_out_r <= '0;
    end else begin
      rows_r      <= i_tex_rows;
      crows_r     <= i_tex_crows;
      rows_out_r  <= rows_r;
      crows_out_r <= crows_r;
    end
  end

  assign o_rows  = rows_out_r;
  assign o_crows = crows_out_r;

  // ==========================================================================
  // Banks, one copy per reader
  // ==========================================================================
  // Every bank takes its read enable and address from the bank fields of the
  // request, which the reader registers once per bank. The slot and word
  // fields only order the footprint.
  for (genvar reader = 0; reader < 2; reader++) begin : g_reader
    logic [1:0][1:0][TWORD_BITS-1:0] ldata;
    logic [1:0][1:0][TWORD_BITS-1:0] cdata;

    for (genvar row_par = 0; row_par < 2; row_par++) begin : g_row
      for (genvar word_par = 0; word_par < 2; word_par++) begin : g_word
        fdb_ram_1r1w #(
            .WIDTH(TWORD_BITS),
            .DEPTH(LDEPTH)
        ) u_luma (
            .i_clk(i_clk),
            .i_wen   (i_rst_n && wvalid_r && !wr_r.chroma && (wr_r.slot[0] == 1'(row_par))
                    && (wr_r.word[0] == 1'(word_par))),
            .i_waddr(lwaddr),
            .i_wdata(wr_r.data),
            .i_ren(i_rst_n && i_req[reader].lren[row_par][word_par]),
            .i_raddr(i_req[reader].laddr[row_par][word_par]),
            .o_rdata(ldata[row_par][word_par])
        );

        fdb_ram_1r1w #(
            .WIDTH(TWORD_BITS),
            .DEPTH(CDEPTH)
        ) u_chroma (
            .i_clk(i_clk),
            .i_wen   (i_rst_n && wvalid_r && wr_r.chroma && (wr_r.slot[0] == 1'(row_par))
                    && (wr_r.word[0] == 1'(word_par))),
            .i_waddr(cwaddr),
            .i_wdata(wr_r.data),
            .i_ren(i_rst_n && i_req[reader].cren[row_par][word_par]),
            .i_raddr(i_req[reader].caddr[row_par][word_par]),
            .o_rdata(cdata[row_par][word_par])
        );
      end
    end

    // Footprint order
    logic [1:0] lrow_par_r;
    logic [1:0] crow_par_r;
    logic       lword_par_r;
    logic       cword_par_r;

    always_ff @(posedge i_clk) begin
      lrow_par_r  <= {i_req[reader].lslot1[0], i_req[reader].lslot0[0]};
      crow_par_r  <= {i_req[reader].cslot1[0], i_req[reader].cslot0[0]};
      lword_par_r <= i_req[reader].lword[0];
      cword_par_r <= i_req[reader].cword[0];
    end

    always_ff @(posedge i_clk) begin
      for (int row = 0; row < 2; row++) begin
        o_rsp[reader].luma[row][0]   <= ldata[lrow_par_r[row]][lword_par_r];
        o_rsp[reader].luma[row][1]   <= ldata[lrow_par_r[row]][!lword_par_r];
        o_rsp[reader].chroma[row][0] <= cdata[crow_par_r[row]][cword_par_r];
        o_rsp[reader].chroma[row][1] <= cdata[crow_par_r[row]][!cword_par_r];
      end
    end
  end

  // ==========================================================================
  // Slot release
  // ==========================================================================
  logic [ ROW_BITS-1:0] lneed_min_r;
  logic [CROW_BITS-1:0] cneed_min_r;
  logic [ ROW_BITS-1:0] lfree_r;
  logic [CROW_BITS-1:0] cfree_r;
  logic [ ROW_BITS-1:0] ldiff;
  logic [CROW_BITS-1:0] cdiff;

  // Running row numbers wrap, so the older of two is found by the sign of
  // their difference.
  assign ldiff = i_need[0].lrow - i_need[1].lrow;
  assign cdiff = i_need[0].crow - i_need[1].crow;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      lneed_min_r <= '0;
      cneed_min_r <= '0;
      lfree_r     <= ROW_BITS'(TEX_ROWS);
      cfree_r     <= CROW_BITS'(TEX_CROWS);
    end else begin
      lneed_min_r <= ldiff[ROW_BITS-1] ? i_need[0].lrow : i_need[1].lrow;
      cneed_min_r <= cdiff[CROW_BITS-1] ? i_need[0].crow : i_need[1].crow;
      lfree_r     <= lneed_min_r + ROW_BITS'(TEX_ROWS);
      cfree_r     <= cneed_min_r + CROW_BITS'(TEX_CROWS);
    end
  end

  assign o_lfree = lfree_r;
  assign o_cfree = cfree_r;

  // ==========================================================================
  // Assertions
  // ==========================================================================
`ifndef SYNTHESIS
  initial begin
    assert ((WORDS_PER_ROW & (WORDS_PER_ROW - 1)) == 0)
    else $error("words per row must be a power of two");
    assert ((TEX_ROWS % 2 == 0) && (TEX_CROWS % 2 == 0))
    else $error("ring sizes must be even");
  end

  a_wr_slot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_tex_wvalid |-> (i_tex_wr.chroma ? (int'(i_tex_wr.slot) < TEX_CROWS)
                                      : (int'(i_tex_wr.slot) < TEX_ROWS)))
  else $error("texture write slot out of range");

  for (genvar reader = 0; reader < 2; reader++) begin : g_check
    a_lslot :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_req[reader].lvalid |-> ((int'(i_req[reader].lslot0) < TEX_ROWS)
                                && (int'(i_req[reader].lslot1) < TEX_ROWS)))
    else $error("luma read slot out of range");
    a_cslot :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_req[reader].cvalid |-> ((int'(i_req[reader].cslot0) < TEX_CROWS)
                                && (int'(i_req[reader].cslot1) < TEX_CROWS)))
    else $error("CbCr read slot out of range");
    a_lrows :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_req[reader].lvalid |-> ((i_req[reader].lslot0 == i_req[reader].lslot1)
                                || (i_req[reader].lslot0[0] != i_req[reader].lslot1[0])))
    else $error("luma footprint rows of equal parity");
    a_crows :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_req[reader].cvalid |-> ((i_req[reader].cslot0 == i_req[reader].cslot1)
                                || (i_req[reader].cslot0[0] != i_req[reader].cslot1[0])))
    else $error("CbCr footprint rows of equal parity");

    // Bank fields against the footprint
    a_lren :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_req[reader].lren == {4{i_req[reader].lvalid}})
    else $error("luma bank enables differ from lvalid");
    a_cren :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_req[reader].cren == {4{i_req[reader].cvalid}})
    else $error("CbCr bank enables differ from cvalid");
    for (genvar row_par = 0; row_par < 2; row_par++) begin : g_row
      for (genvar word_par = 0; word_par < 2; word_par++) begin : g_word
        a_laddr :
        assert property (@(posedge i_clk) disable iff (!i_rst_n)
          i_req[reader].lvalid |-> (i_req[reader].laddr[row_par][word_par] == tex_laddr(
            i_req[reader].lslot0,
            i_req[reader].lslot1,
            i_req[reader].lword,
            1'(row_par),
            1'(word_par)
        )))
        else $error("luma bank address differs from the footprint");
        a_caddr :
        assert property (@(posedge i_clk) disable iff (!i_rst_n)
          i_req[reader].cvalid |-> (i_req[reader].caddr[row_par][word_par] == tex_caddr(
            i_req[reader].cslot0,
            i_req[reader].cslot1,
            i_req[reader].cword,
            1'(row_par),
            1'(word_par)
        )))
        else $error("CbCr bank address differs from the footprint");
      end
    end

    a_need_lmono :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) $past(
        i_rst_n
    ) |-> ($signed(
        i_need[reader].lrow - $past(i_need[reader].lrow)
    ) >= 0))
    else $error("luma need moved backward");
    a_need_cmono :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) $past(
        i_rst_n
    ) |-> ($signed(
        i_need[reader].crow - $past(i_need[reader].crow)
    ) >= 0))
    else $error("CbCr need moved backward");
  end

  // Free limits
  a_lfree_mono :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $past(
      i_rst_n
  ) |-> ($signed(
      o_lfree - $past(o_lfree)
  ) >= 0))
  else $error("luma free limit moved backward");
  a_cfree_mono :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $past(
      i_rst_n
  ) |-> ($signed(
      o_cfree - $past(o_cfree)
  ) >= 0))
  else $error("CbCr free limit moved backward");

  // The two readers are at most two frames apart.
  logic signed [ ROW_BITS-1:0] ldistance;
  logic signed [CROW_BITS-1:0] cdistance;

  assign ldistance = ldiff;
  assign cdistance = cdiff;

  a_need_distance :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (int'(ldistance) >= -2 * MAX_HEIGHT) && (int'(ldistance) <= 2 * MAX_HEIGHT)
    && (int'(cdistance) >= -MAX_HEIGHT) && (int'(cdistance) <= MAX_HEIGHT))
  else $error("texture needs %0d and %0d too far apart", i_need[0].lrow, i_need[1].lrow);
`endif

endmodule
