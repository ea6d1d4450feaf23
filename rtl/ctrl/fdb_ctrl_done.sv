// ============================================================================
// fdb_ctrl_done.sv : frame completion FIFO
// ============================================================================

module fdb_ctrl_done
  import fdb_pkg::*;
#(
    parameter int DEPTH      = DONE_FIFO_DEPTH,
    parameter int LEVEL_BITS = $clog2(DEPTH + 1)
) (
    input logic i_clk,
    input logic i_rst_n,

    input logic                   i_push,
    input logic    [SEQ_BITS-1:0] i_seq,
    input fflags_t                i_flags,
    input logic                   i_pop,

    output logic                   o_valid,
    output logic    [SEQ_BITS-1:0] o_seq,
    output fflags_t                o_flags,
    output logic                   o_overflow
);

  localparam int PTR_BITS = $clog2(DEPTH);

  typedef struct packed {
    logic [SEQ_BITS-1:0] seq;
    fflags_t             flags;
  } entry_t;

  entry_t                  entry_r    [DEPTH];
  logic   [  PTR_BITS-1:0] wr_ptr_r;
  logic   [  PTR_BITS-1:0] rd_ptr_r;
  logic   [LEVEL_BITS-1:0] level_r;
  logic                    overflow_r;
  logic                    pop;
  logic                    push;
  logic                    lost;

  function automatic logic [PTR_BITS-1:0] next_ptr(input logic [PTR_BITS-1:0] ptr);
    return (int'(ptr) == DEPTH - 1) ? '0 : ptr + 1'b1;
  endfunction

  // ==========================================================================
  // Push and pop
  // ==========================================================================
  // A pop frees its entry in the same cycle, so a completion that meets a
  // pop on a full FIFO is kept.
  assign pop  = i_pop && (level_r != '0);
  assign push = i_push && ((int'(level_r) < DEPTH) || pop);
  assign lost = i_push && !push;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wr_ptr_r   <= '0;
      rd_ptr_r   <= '0;
      level_r    <= '0;
      overflow_r <= 1'b0;
    end else begin
      if (push) begin
        wr_ptr_r <= next_ptr(wr_ptr_r);
      end
      if (pop) begin
        rd_ptr_r <= next_ptr(rd_ptr_r);
      end

      if (push && !pop) begin
        level_r <= level_r + 1'b1;
      end else if (pop && !push) begin
        level_r <= level_r - 1'b1;
      end

      if (lost) begin
        overflow_r <= 1'b1;
      end else if (pop) begin
        overflow_r <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (push) begin
      entry_r[wr_ptr_r] <= '{seq: i_seq, flags: i_flags};
    end
  end

  assign o_valid    = (level_r != '0);
  assign o_seq      = entry_r[rd_ptr_r].seq;
  assign o_flags    = entry_r[rd_ptr_r].flags;
  assign o_overflow = overflow_r;

  // ==========================================================================
  // Assertions
  // ==========================================================================
`ifndef SYNTHESIS
  a_level_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) int'(level_r) <= DEPTH)
  else $error("completion FIFO level out of range");
  a_overflow_full :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) overflow_r |-> o_valid)
  else $error("overflow flag set with an empty completion FIFO");
  a_head_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (o_valid && !pop) |=> (o_valid && $stable(
      o_seq
  ) && $stable(
      o_flags
  )))
  else $error("completion FIFO head changed without a pop");
  a_lost_full :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) lost |-> (int'(level_r) == DEPTH))
  else $error("completion dropped with space in the FIFO");
`endif

endmodule
