// ============================================================================
// tb_fdb_tband_fv.sv : random band writes and footprints under the checks
// ============================================================================

module tb_fdb_tband_fv;
  import fdb_pkg::*;
  import fdb_rev_pkg::*;

  localparam int CYCLES = 200_000;

  logic                           clk;
  logic                           rst_n;
  logic                           wvalid;
  tex_wr_t                        wr;
  tex_req_t  [               1:0] req;
  tex_need_t [               1:0] need;
  logic      [ TEX_SLOT_BITS-1:0] lslot;
  logic      [ WORD_IDX_BITS-1:0] lword;
  logic      [TEX_CSLOT_BITS-1:0] cslot;
  logic      [ WORD_IDX_BITS-1:0] cword;

  fdb_tband_fv u_fv (
      .i_clk       (clk),
      .i_rst_n     (rst_n),
      .i_tex_wvalid(wvalid),
      .i_tex_wr    (wr),
      .i_req       (req),
      .i_need      (need),
      .i_tex_rows  ('0),
      .i_tex_crows ('0),
      .i_lslot     (lslot),
      .i_lword     (lword),
      .i_cslot     (cslot),
      .i_cword     (cword)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  // ==========================================================================
  // Stimulus
  // ==========================================================================
  // Slots and words are drawn near the watched ones half of the time.
  function automatic int near(input int watched, input int size);
    if ($urandom_range(0, 1) == 0) begin
      return $urandom_range(0, size - 1);
    end
    return (watched + size - $urandom_range(0, 1)) % size;
  endfunction

  function automatic logic [TWORD_BITS-1:0] random_word();
    logic [TWORD_BITS-1:0] bits;
    for (int i = 0; i < TWORD_BITS; i += 32) begin
      bits[i+:32] = $urandom;
    end
    return bits;
  endfunction

  function automatic tex_req_t random_req(input int write_weight);
    tex_req_t result;
    int       row;
    result.lvalid = $urandom_range(0, 99) >= write_weight;
    row           = near(int'(u_fv.lslot_r), TEX_ROWS);
    result.lslot0 = TEX_SLOT_BITS'(row);
    result.lslot1 = TEX_SLOT_BITS'($urandom_range(0, 3) == 0 ? row : (row + 1) % TEX_ROWS);
    result.lword  = WORD_IDX_BITS'(near(int'(u_fv.lword_r), WORDS_PER_ROW));
    result.cvalid = $urandom_range(0, 99) >= write_weight;
    row           = near(int'(u_fv.cslot_r), TEX_CROWS);
    result.cslot0 = TEX_CSLOT_BITS'(row);
    result.cslot1 = TEX_CSLOT_BITS'($urandom_range(0, 3) == 0 ? row : (row + 1) % TEX_CROWS);
    result.cword  = WORD_IDX_BITS'(near(int'(u_fv.cword_r), WORDS_PER_ROW));
    result.lren   = {4{result.lvalid}};
    result.cren   = {4{result.cvalid}};
    for (int row_par = 0; row_par < 2; row_par++) begin
      for (int word_par = 0; word_par < 2; word_par++) begin
        result.laddr[row_par][word_par] =
            tex_laddr(result.lslot0, result.lslot1, result.lword, 1'(row_par), 1'(word_par));
        result.caddr[row_par][word_par] =
            tex_caddr(result.cslot0, result.cslot1, result.cword, 1'(row_par), 1'(word_par));
      end
    end
    return result;
  endfunction

  int resets;
  int write_weight;
  int checks;

  initial begin
    resets       = 0;
    checks       = 0;
    write_weight = 50;
    rst_n        = 1'b0;
    wvalid       = 1'b0;
    wr           = '0;
    req          = '0;
    need         = '0;

    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      @(negedge clk);
      if (cycle < 2 || $urandom_range(0, 4999) == 0) begin
        rst_n        = 1'b0;
        resets       = resets + 1;
        write_weight = $urandom_range(10, 90);
        lslot        = TEX_SLOT_BITS'($urandom_range(0, TEX_ROWS - 1));
        lword        = WORD_IDX_BITS'($urandom);
        cslot        = TEX_CSLOT_BITS'($urandom_range(0, TEX_CROWS - 1));
        cword        = WORD_IDX_BITS'($urandom);
      end else begin
        rst_n = 1'b1;
      end

      wvalid = $urandom_range(0, 99) < write_weight;
      wr.chroma = $urandom_range(0, 1) == 1;
      wr.slot = wr.chroma ? TEX_SLOT_BITS'(near(int'(u_fv.cslot_r), TEX_CROWS)) :
          TEX_SLOT_BITS'(near(int'(u_fv.lslot_r), TEX_ROWS));
      wr.word = WORD_IDX_BITS'(near(int'(wr.chroma ? u_fv.cword_r : u_fv.lword_r), WORDS_PER_ROW));
      wr.data = random_word();
      for (int reader = 0; reader < 2; reader++) begin
        req[reader] = random_req(write_weight);
      end
    end

    $display("tband sim: %0d cycles, %0d resets, %0d footprints on a watched word", CYCLES, resets,
             checks);
    $finish;
  end

  always @(posedge clk) begin
    if ((|u_fv.lhit) || (|u_fv.chit)) begin
      checks <= checks + 1;
    end
  end

endmodule
