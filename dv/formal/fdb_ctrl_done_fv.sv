// ============================================================================
// fdb_ctrl_done_fv.sv : completion FIFO order against a tagged entry
// ============================================================================

module fdb_ctrl_done_fv
  import fdb_pkg::*;
#(
    parameter int DEPTH = DONE_FIFO_DEPTH
) (
    input logic                   i_clk,
    input logic                   i_rst_n,
    input logic                   i_push,
    input logic    [SEQ_BITS-1:0] i_seq,
    input fflags_t                i_flags,
    input logic                   i_pop,

    // Tag this completion if none is tagged
    input logic i_tag
);

  localparam int LEVEL_BITS = $clog2(DEPTH + 1);
  localparam int PTR_BITS = $clog2(DEPTH);

  function automatic logic [PTR_BITS-1:0] ptr_add(input logic [PTR_BITS-1:0] ptr,
                                                  input logic [LEVEL_BITS-1:0] offset);
    return PTR_BITS'(fdb_fv_pkg::ring_add(int'(ptr), int'(offset), DEPTH));
  endfunction

  // ==========================================================================
  // Design under test
  // ==========================================================================
  logic                   valid;
  logic    [SEQ_BITS-1:0] seq;
  fflags_t                flags;
  logic                   overflow;

  fdb_ctrl_done #(
      .DEPTH(DEPTH)
  ) u_dut (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_push    (i_push),
      .i_seq     (i_seq),
      .i_flags   (i_flags),
      .i_pop     (i_pop),
      .o_valid   (valid),
      .o_seq     (seq),
      .o_flags   (flags),
      .o_overflow(overflow)
  );

  // ==========================================================================
  // FIFO model and tagged entry
  // ==========================================================================
  // A completion is kept when an entry is free before the cycle or a pop
  // frees one in it. Otherwise it is lost and flagged until the next pop.
  logic    [LEVEL_BITS-1:0] held_r;
  logic                     lost_r;
  logic                     pop;
  logic                     keep;
  logic                     lose;
  logic                     tagged_r;
  logic    [LEVEL_BITS-1:0] ahead_r;
  logic    [  SEQ_BITS-1:0] tag_seq_r;
  fflags_t                  tag_flags_r;
  logic                     tag_popped;

  assign pop        = i_pop && held_r != '0;
  assign keep       = i_push && (int'(held_r) < DEPTH || pop);
  assign lose       = i_push && !keep;
  assign tag_popped = tagged_r && ahead_r == '0 && pop;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      held_r   <= '0;
      lost_r   <= 1'b0;
      tagged_r <= 1'b0;
      ahead_r  <= '0;
    end else begin
      held_r <= held_r + LEVEL_BITS'(keep) - LEVEL_BITS'(pop);

      if (lose) begin
        lost_r <= 1'b1;
      end else if (pop) begin
        lost_r <= 1'b0;
      end

      if (!tagged_r && keep && i_tag) begin
        tagged_r    <= 1'b1;
        ahead_r     <= held_r - LEVEL_BITS'(pop);
        tag_seq_r   <= i_seq;
        tag_flags_r <= i_flags;
      end else if (tag_popped) begin
        tagged_r <= 1'b0;
      end else if (tagged_r && pop) begin
        ahead_r <= ahead_r - 1'b1;
      end
    end
  end

  // ==========================================================================
  // FIFO registers
  // ==========================================================================
  // Used by the lemmas only, which make the properties inductive
  logic [PTR_BITS-1:0] tag_ptr;
  logic                tag_entry_kept;

  assign tag_ptr = ptr_add(u_dut.rd_ptr_r, ahead_r);
  assign tag_entry_kept = u_dut.entry_r[tag_ptr].seq == tag_seq_r
                       && u_dut.entry_r[tag_ptr].flags == tag_flags_r;

  // ==========================================================================
  // Properties
  // ==========================================================================
`ifdef FORMAL
  fdb_fv_start u_start (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n)
  );

  l_pointers :
  assert property (@(posedge i_clk) !i_rst_n || u_dut.wr_ptr_r == ptr_add(u_dut.rd_ptr_r, held_r));
  l_level :
  assert property (@(posedge i_clk) !i_rst_n || u_dut.level_r == held_r);
  l_tag_entry :
  assert property (@(posedge i_clk) !i_rst_n || !tagged_r || tag_entry_kept);

  p_order :
  assert property (@(posedge i_clk)
    !i_rst_n || !tag_popped || (seq == tag_seq_r && flags == tag_flags_r));
  p_kept :
  assert property (@(posedge i_clk) !i_rst_n || !tagged_r || ahead_r < held_r);
  p_valid :
  assert property (@(posedge i_clk) !i_rst_n || (valid == (held_r != '0) && int'(held_r) <= DEPTH));
  p_lost_flagged :
  assert property (@(posedge i_clk) !i_rst_n || overflow == lost_r);
`else
  l_pointers :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) u_dut.wr_ptr_r == ptr_add(
      u_dut.rd_ptr_r, held_r
  ))
  else $error("completion FIFO: pointers differ from the entries held");
  l_level :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) u_dut.level_r == held_r)
  else $error("completion FIFO: level differs from the entries held");
  l_tag_entry :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) tagged_r |-> tag_entry_kept)
  else $error("completion FIFO: tagged entry overwritten");

  p_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    tag_popped |-> seq == tag_seq_r && flags == tag_flags_r)
  else $error("completion FIFO: entry popped out of order or changed");
  p_kept :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) tagged_r |-> ahead_r < held_r)
  else $error("completion FIFO: tagged entry lost");
  p_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    valid == (held_r != '0) && int'(held_r) <= DEPTH)
  else $error("completion FIFO: valid differs from the entries held");
  p_lost_flagged :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) overflow == lost_r)
  else $error("completion FIFO: overflow flag differs from the lost completions");
`endif

endmodule
