// ============================================================================
// fdb_ctrl_queue.sv : four-deep job queue
// ============================================================================

module fdb_ctrl_queue
  import fdb_pkg::*;
#(
    parameter int DEPTH      = JOB_QUEUE_DEPTH,
    parameter int LEVEL_BITS = $clog2(DEPTH + 1)
) (
    input logic i_clk,
    input logic i_rst_n,

    input  logic                  i_push,
    input  job_t                  i_job,
    output logic [LEVEL_BITS-1:0] o_level,

    output logic o_job_valid,
    output job_t o_job,
    input  logic i_job_take
);

  // Four jobs hold about 12 kbit, so the entries sit in the RAM wrapper and
  // the head is kept in its read register. A take reloads the head in the
  // same cycle when the next entry was written earlier, which leaves no gap.

  localparam int PTR_BITS = $clog2(DEPTH);
  localparam int JOB_BITS = $bits(job_t);

  logic [  PTR_BITS-1:0] wr_ptr_r;
  logic [  PTR_BITS-1:0] rd_ptr_r;
  logic [  PTR_BITS-1:0] rd_ptr_next;
  logic [LEVEL_BITS-1:0] level_r;
  logic                  head_r;
  logic                  reload;
  logic                  fill;
  logic                  ram_ren;
  logic [  PTR_BITS-1:0] ram_raddr;
  logic [  JOB_BITS-1:0] ram_rdata;

  function automatic logic [PTR_BITS-1:0] next_ptr(input logic [PTR_BITS-1:0] ptr);
    return (int'(ptr) == DEPTH - 1) ? '0 : ptr + 1'b1;
  endfunction

  // ==========================================================================
  // Head prefetch
  // ==========================================================================
  assign rd_ptr_next = next_ptr(rd_ptr_r);
  assign reload      = i_job_take && (int'(level_r) >= 2);
  assign fill        = !head_r && (level_r != '0);
  assign ram_ren     = reload || fill;
  assign ram_raddr   = reload ? rd_ptr_next : rd_ptr_r;

  // ==========================================================================
  // Pointers and level
  // ==========================================================================
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wr_ptr_r <= '0;
      rd_ptr_r <= '0;
      level_r  <= '0;
      head_r   <= 1'b0;
    end else begin
      if (i_push) begin
        wr_ptr_r <= next_ptr(wr_ptr_r);
      end

      if (i_job_take) begin
        rd_ptr_r <= rd_ptr_next;
      end

      if (i_push && !i_job_take) begin
        level_r <= level_r + 1'b1;
      end else if (i_job_take && !i_push) begin
        level_r <= level_r - 1'b1;
      end

      if (i_job_take) begin
        head_r <= reload;
      end else if (fill) begin
        head_r <= 1'b1;
      end
    end
  end

  // ==========================================================================
  // Storage
  // ==========================================================================
  fdb_ram_1r1w #(
      .WIDTH(JOB_BITS),
      .DEPTH(DEPTH)
  ) u_ram (
      .i_clk  (i_clk),
      .i_wen  (i_push),
      .i_waddr(wr_ptr_r),
      .i_wdata(i_job),
      .i_ren  (ram_ren),
      .i_raddr(ram_raddr),
      .o_rdata(ram_rdata)
  );

  assign o_level     = level_r;
  assign o_job_valid = head_r && i_rst_n;
  assign o_job       = job_t'(ram_rdata);

  // ==========================================================================
  // Assertions
  // ==========================================================================
`ifndef SYNTHESIS
  a_level_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) int'(level_r) <= DEPTH)
  else $error("job queue level out of range");
  a_push_space :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_push |-> (int'(level_r) < DEPTH))
  else $error("push into a full job queue");
  a_take_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_job_take |-> o_job_valid)
  else $error("job taken while none is offered");
  a_head_level :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) head_r |-> (level_r != '0))
  else $error("head loaded in an empty queue");
  a_job_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (o_job_valid && !i_job_take) |=> (o_job_valid && $stable(
      o_job
  )))
  else $error("offered job changed before the take");
  a_fill_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (level_r != '0) |-> ##[0:1] head_r)
  else $error("queued job not offered within a cycle");
`endif

endmodule
