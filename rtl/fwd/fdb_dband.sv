// ============================================================================
// fdb_dband.sv : banked warped-depth ring with two clients
// ============================================================================

module fdb_dband
  import fdb_pkg::*;
#(
    parameter int INDEX    = 0,
    parameter int BANKS    = 4,
    parameter int WAIT_MAX = 4
) (
    input  logic i_clk,
    input  logic i_rst_n,
    output logic o_init_done,

    // Forward warper
    input  logic                       i_fwd_ren,
    input  logic [DBAND_SLOT_BITS-1:0] i_fwd_rslot,
    input  logic [  WORD_IDX_BITS-1:0] i_fwd_rword,
    output logic [     EWORD_BITS-1:0] o_fwd_rdata,
    input  logic                       i_fwd_wen,
    input  logic [DBAND_SLOT_BITS-1:0] i_fwd_wslot,
    input  logic [  WORD_IDX_BITS-1:0] i_fwd_wword,
    input  logic [     EWORD_BITS-1:0] i_fwd_wdata,
    input  logic                       i_fwd_wnext,
    input  logic [  WORD_IDX_BITS-1:0] i_fwd_wnext_word,
    output logic                       o_fwd_hold,

    // Post-filter read and clear
    input  logic                       i_pf_req,
    input  logic [DBAND_SLOT_BITS-1:0] i_pf_slot,
    input  logic [  WORD_IDX_BITS-1:0] i_pf_word,
    output logic                       o_pf_gnt,
    output logic                       o_pf_rvalid,
    output logic [     EWORD_BITS-1:0] o_pf_rdata
);

  // ==========================================================================
  // Bank geometry
  // ==========================================================================
  // Word w of a row sits in bank w mod BANKS, at {slot, w / BANKS}.
  localparam int BANK_BITS = $clog2(BANKS);
  localparam int LOCAL_BITS = WORD_IDX_BITS - BANK_BITS;
  localparam int ADDR_BITS = DBAND_SLOT_BITS + LOCAL_BITS;
  localparam int DEPTH = DBAND_ROWS << LOCAL_BITS;
  localparam int WAIT_BITS = $clog2(WAIT_MAX + 1);

  typedef logic [BANK_BITS-1:0] bank_idx_t;
  typedef logic [ADDR_BITS-1:0] bank_addr_t;

  // Each helper looks at one part of the word index.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic bank_idx_t bank_of(input logic [WORD_IDX_BITS-1:0] word);
    return word[BANK_BITS-1:0];
  endfunction

  function automatic bank_addr_t addr_of(input logic [DBAND_SLOT_BITS-1:0] slot,
                                         input logic [WORD_IDX_BITS-1:0] word);
    return {slot, word[WORD_IDX_BITS-1:BANK_BITS]};
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // ==========================================================================
  // Initialization sweep
  // ==========================================================================
  logic       init_done_r;
  bank_addr_t init_addr_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      init_done_r <= 1'b0;
      init_addr_r <= '0;
    end else if (!init_done_r) begin
      if (int'(init_addr_r) == DEPTH - 1) begin
        init_done_r <= 1'b1;
      end
      init_addr_r <= init_addr_r + 1'b1;
    end
  end

  assign o_init_done = init_done_r;

  // ==========================================================================
  // Post-filter arbitration
  // ==========================================================================
  // The post-filter reads a word in one cycle and clears it in the next, which
  // matches the forward warper's read then write-back pattern. It may take a
  // bank that the warper neither reads now nor writes next cycle. After
  // WAIT_MAX refusals the warper is held for one cycle.
  logic       [WAIT_BITS-1:0] wait_r;
  logic                       hold_r;
  logic                       pf_free;
  logic                       pf_gnt;
  logic                       clear_r;
  bank_idx_t                  clear_bank_r;
  bank_addr_t                 clear_addr_r;
  // The read selects are kept in one copy per 64 data bits, to bound their
  // fan-out into the read data multiplexers.
  localparam int SEL_COPIES = (EWORD_BITS + 63) / 64;

  (* keep *)bank_idx_t [SEL_COPIES-1:0] pf_bank_r;
  (* keep *)bank_idx_t [SEL_COPIES-1:0] fwd_bank_r;

  assign pf_free = !(i_fwd_ren && bank_of(
      i_fwd_rword
  ) == bank_of(
      i_pf_word
  )) && !(i_fwd_wnext && bank_of(
      i_fwd_wnext_word
  ) == bank_of(
      i_pf_word
  ));
  assign pf_gnt = init_done_r && i_pf_req && (hold_r || pf_free);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wait_r      <= '0;
      hold_r      <= 1'b0;
      clear_r     <= 1'b0;
      o_pf_rvalid <= 1'b0;
    end else begin
      if (pf_gnt || !i_pf_req) begin
        wait_r <= '0;
      end else if (int'(wait_r) < WAIT_MAX) begin
        wait_r <= wait_r + 1'b1;
      end
      hold_r      <= i_pf_req && !pf_gnt && (int'(wait_r) >= WAIT_MAX - 1);
      clear_r     <= pf_gnt;
      o_pf_rvalid <= pf_gnt;
    end
  end

  always_ff @(posedge i_clk) begin
    clear_bank_r <= bank_of(i_pf_word);
    clear_addr_r <= addr_of(i_pf_slot, i_pf_word);
    pf_bank_r    <= {SEL_COPIES{bank_of(i_pf_word)}};
    fwd_bank_r   <= {SEL_COPIES{bank_of(i_fwd_rword)}};
  end

  assign o_pf_gnt   = pf_gnt;
  assign o_fwd_hold = hold_r;

  // ==========================================================================
  // Banks
  // ==========================================================================
  logic [EWORD_BITS-1:0] rdata[BANKS];

  for (genvar b = 0; b < BANKS; b++) begin : g_bank
    logic                        ren;
    logic                        wen;
    bank_addr_t                  raddr;
    bank_addr_t                  waddr;
    logic       [EWORD_BITS-1:0] wdata;
    logic                        fwd_read;
    logic                        pf_read;
    logic                        fwd_write;
    logic                        pf_clear;

    assign fwd_read  = i_fwd_ren && bank_of(i_fwd_rword) == bank_idx_t'(b);
    assign pf_read   = pf_gnt && bank_of(i_pf_word) == bank_idx_t'(b);
    assign fwd_write = i_fwd_wen && bank_of(i_fwd_wword) == bank_idx_t'(b);
    assign pf_clear  = clear_r && clear_bank_r == bank_idx_t'(b);

    always_comb begin
      ren   = i_rst_n && (fwd_read || pf_read);
      raddr = pf_read ? addr_of(i_pf_slot, i_pf_word) : addr_of(i_fwd_rslot, i_fwd_rword);
      wen   = i_rst_n && (!init_done_r || fwd_write || pf_clear);
      if (!init_done_r) begin
        waddr = init_addr_r;
        wdata = '0;
      end else if (pf_clear) begin
        waddr = clear_addr_r;
        wdata = '0;
      end else begin
        waddr = addr_of(i_fwd_wslot, i_fwd_wword);
        wdata = i_fwd_wdata;
      end
    end

    fdb_ram_1r1w #(
        .WIDTH(EWORD_BITS),
        .DEPTH(DEPTH)
    ) u_ram (
        .i_clk  (i_clk),
        .i_wen  (wen),
        .i_waddr(waddr),
        .i_wdata(wdata),
        .i_ren  (ren),
        .i_raddr(raddr),
        .o_rdata(rdata[b])
    );

`ifndef SYNTHESIS
    a_one_reader :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) !(fwd_read && pf_read))
    else $error("band %0d bank %0d: two readers", INDEX, b);
    a_one_writer :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) !(fwd_write && pf_clear))
    else $error("band %0d bank %0d: two writers", INDEX, b);
`endif
  end

  always_comb begin
    for (int i = 0; i < EWORD_BITS; i++) begin
      o_fwd_rdata[i] = rdata[fwd_bank_r[i/64]][i];
      o_pf_rdata[i]  = rdata[pf_bank_r[i/64]][i];
    end
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================
`ifndef SYNTHESIS
  initial begin
    assert (BANKS >= 2 && (1 << BANK_BITS) == BANKS && BANKS <= WORDS_PER_ROW)
    else $error("BANKS must be a power of two within a row");
    assert ((1 << WORD_IDX_BITS) == WORDS_PER_ROW)
    else $error("words per row must be a power of two");
  end

  a_no_access_in_init :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !init_done_r |-> !i_fwd_ren && !i_fwd_wen && !i_pf_req)
  else $error("band %0d: access during the initialization sweep", INDEX);
  a_hold_respected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) hold_r |-> !i_fwd_ren && !i_fwd_wnext)
  else $error("band %0d: forward warper ignored the hold", INDEX);
  a_wnext_kept :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_fwd_wnext |=> i_fwd_wen && i_fwd_wword == $past(
      i_fwd_wnext_word
  ))
  else $error("band %0d: announced write did not happen", INDEX);
  // Only the warper writes entries other than zero, and it writes none with
  // code 0, so a hole always carries tag 0.
  logic hole_tag_set;

  always_comb begin
    hole_tag_set = 1'b0;
    for (int l = 0; l < WORD_PIX; l++) begin
      if (i_fwd_wdata[l*ENTRY_BITS+:ENTRY_BITS] == ENTRY_BITS'(1)) begin
        hole_tag_set = 1'b1;
      end
    end
  end

  a_hole_tag :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_fwd_wen |-> !hole_tag_set)
  else $error("band %0d: hole written with tag 1", INDEX);
  a_write_announced :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_fwd_wen |-> $past(i_fwd_wnext))
  else $error("band %0d: unannounced write", INDEX);
  a_req_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (i_pf_req && !pf_gnt) |=> i_pf_req && $stable(
      i_pf_slot
  ) && $stable(
      i_pf_word
  ))
  else $error("band %0d: post-filter request changed before its grant", INDEX);
  a_bounded_wait :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (i_pf_req && init_done_r) |-> ##[0:WAIT_MAX+1] pf_gnt)
  else $error("band %0d: post-filter starved", INDEX);
`endif

endmodule
