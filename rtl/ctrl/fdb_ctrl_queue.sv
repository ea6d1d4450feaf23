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
  // the head is kept in their read registers. A job is split into PARTS
  // slices in separate RAMs, each written and read one cycle after the one
  // before, so that no macro address or enable net spans a whole job. The
  // slices after the first are written from i_job in the cycles after the
  // push, which the staging registers hold for at least three cycles.

  localparam int PTR_BITS = $clog2(DEPTH);
  localparam int JOB_BITS = $bits(job_t);
  localparam int PARTS = 2;
  localparam int PART_BITS = (JOB_BITS + PARTS - 1) / PARTS;

  logic [LEVEL_BITS-1:0] level_r;
  logic                  head_r;
  logic [     PARTS-2:0] write_r;
  logic [     PARTS-2:0] read_r;
  logic [     PARTS-1:0] write;
  logic [     PARTS-1:0] read;
  logic                  load;
  logic [  JOB_BITS-1:0] job_in;
  logic [  JOB_BITS-1:0] job_out;

  function automatic logic [PTR_BITS-1:0] next_ptr(input logic [PTR_BITS-1:0] ptr);
    return (int'(ptr) == DEPTH - 1) ? '0 : ptr + 1'b1;
  endfunction

  // ==========================================================================
  // Head load
  // ==========================================================================
  assign job_in = i_job;
  assign load   = !head_r && (level_r != '0) && (read_r == '0);
  assign write  = {write_r[PARTS-2:0], i_push};
  assign read   = {read_r[PARTS-2:0], load};

  // ==========================================================================
  // Level and head
  // ==========================================================================
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      level_r <= '0;
      head_r  <= 1'b0;
      write_r <= '0;
      read_r  <= '0;
    end else begin
      write_r <= write[PARTS-2:0];
      read_r  <= read[PARTS-2:0];

      if (i_push && !i_job_take) begin
        level_r <= level_r + 1'b1;
      end else if (i_job_take && !i_push) begin
        level_r <= level_r - 1'b1;
      end

      if (i_job_take) begin
        head_r <= 1'b0;
      end else if (read[PARTS-1]) begin
        head_r <= 1'b1;
      end
    end
  end

  // ==========================================================================
  // Storage, one RAM per slice
  // ==========================================================================
  // Slice 0 holds the top bits with the sequence number and is the one
  // written in the push cycle.
  for (genvar part = 0; part < PARTS; part++) begin : g_part
    localparam int LSB = (PARTS - 1 - part) * PART_BITS;
    localparam int WIDTH = (part == 0) ? JOB_BITS - LSB : PART_BITS;

    logic [PTR_BITS-1:0] wr_ptr_r;
    logic [PTR_BITS-1:0] rd_ptr_r;

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        wr_ptr_r <= '0;
        rd_ptr_r <= '0;
      end else begin
        if (write[part]) begin
          wr_ptr_r <= next_ptr(wr_ptr_r);
        end
        if (read[part]) begin
          rd_ptr_r <= next_ptr(rd_ptr_r);
        end
      end
    end

    fdb_ram_1r1w #(
        .WIDTH(WIDTH),
        .DEPTH(DEPTH)
    ) u_ram (
        .i_clk  (i_clk),
        .i_wen  (write[part]),
        .i_waddr(wr_ptr_r),
        .i_wdata(job_in[LSB+:WIDTH]),
        .i_ren  (read[part]),
        .i_raddr(rd_ptr_r),
        .o_rdata(job_out[LSB+:WIDTH])
    );
  end

  assign o_level     = level_r;
  assign o_job_valid = head_r && i_rst_n;
  assign o_job       = job_t'(job_out);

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
  a_load_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (level_r != '0) |-> ##[0:PARTS] head_r)
  else $error("queued job not offered within %0d cycles", PARTS);

  for (genvar part = 1; part < PARTS; part++) begin : g_held
    localparam int LSB = (PARTS - 1 - part) * PART_BITS;

    a_job_held :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      write[part] |-> job_in[LSB+:PART_BITS] == $past(
        job_in[LSB+:PART_BITS], part
    ))
    else $error("job changed before slice %0d was written", part);
  end
`endif

endmodule
