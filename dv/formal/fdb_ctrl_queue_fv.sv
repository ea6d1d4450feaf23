// ============================================================================
// fdb_ctrl_queue_fv.sv : job queue order against a tagged job
// ============================================================================

module fdb_ctrl_queue_fv
  import fdb_pkg::*;
#(
    parameter int DEPTH = JOB_QUEUE_DEPTH
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_push,
    input job_t i_job,
    input logic i_take,

    // Tag this push if no job is tagged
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
  logic [LEVEL_BITS-1:0] level;
  logic                  job_valid;
  job_t                  job;
  logic                  push;
  logic                  take;

  // The control unit refuses a push to a full queue before it gets here.
  assign push = i_push && int'(level) < DEPTH;
  assign take = i_take && job_valid;

  fdb_ctrl_queue #(
      .DEPTH(DEPTH)
  ) u_dut (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_push     (push),
      .i_job      (i_job),
      .o_level    (level),
      .o_job_valid(job_valid),
      .o_job      (job),
      .i_job_take (take)
  );

  // ==========================================================================
  // Queue model and tagged job
  // ==========================================================================
  logic [LEVEL_BITS-1:0] held_r;
  logic                  tagged_r;
  logic [LEVEL_BITS-1:0] ahead_r;
  logic [  SEQ_BITS-1:0] tag_seq_r;
  logic                  tag_taken;
  logic                  waited_r;

  assign tag_taken = tagged_r && ahead_r == '0 && take;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      held_r   <= '0;
      tagged_r <= 1'b0;
      ahead_r  <= '0;
      waited_r <= 1'b0;
    end else begin
      held_r <= held_r + LEVEL_BITS'(push) - LEVEL_BITS'(take);

      if (!tagged_r && push && i_tag) begin
        tagged_r  <= 1'b1;
        ahead_r   <= held_r - LEVEL_BITS'(take);
        tag_seq_r <= i_job.seq;
      end else if (tag_taken) begin
        tagged_r <= 1'b0;
      end else if (tagged_r && take) begin
        ahead_r <= ahead_r - 1'b1;
      end

      waited_r <= held_r != '0 && !job_valid;
    end
  end

  // ==========================================================================
  // Queue registers
  // ==========================================================================
  // The queue stores every bit of a job alike, so the checks watch the
  // sequence number field only. The proof tools then drop the other fields,
  // which keeps the proof fast.
  logic [PTR_BITS-1:0] tag_ptr;
  job_t                head_data;
  job_t                tag_entry;

  assign tag_ptr   = ptr_add(u_dut.rd_ptr_r, ahead_r);
  assign head_data = job_t'(u_dut.u_ram.g_flops.mem_r[u_dut.rd_ptr_r]);
  assign tag_entry = job_t'(u_dut.u_ram.g_flops.mem_r[tag_ptr]);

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
  l_head_held :
  assert property (@(posedge i_clk) !i_rst_n || !u_dut.head_r || held_r != '0);
  l_head_data :
  assert property (@(posedge i_clk) !i_rst_n || !u_dut.head_r || job.seq == head_data.seq);
  l_tag_entry :
  assert property (@(posedge i_clk) !i_rst_n || !tagged_r || tag_entry.seq == tag_seq_r);

  p_order :
  assert property (@(posedge i_clk) !i_rst_n || !tag_taken || job.seq == tag_seq_r);
  p_kept :
  assert property (@(posedge i_clk) !i_rst_n || !tagged_r || ahead_r < held_r);
  p_level :
  assert property (@(posedge i_clk) !i_rst_n || (level == held_r && int'(held_r) <= DEPTH));
  p_offered :
  assert property (@(posedge i_clk) !i_rst_n || !waited_r || job_valid || held_r == '0);
`else
  l_pointers :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) u_dut.wr_ptr_r == ptr_add(
      u_dut.rd_ptr_r, held_r
  ))
  else $error("job queue: pointers differ from the number of jobs held");
  l_head_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) u_dut.head_r |-> held_r != '0)
  else $error("job queue: head loaded with no job held");
  l_head_data :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) u_dut.head_r |-> job.seq == head_data.seq)
  else $error("job queue: head register differs from the oldest entry");
  l_tag_entry :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) tagged_r |-> tag_entry.seq == tag_seq_r)
  else $error("job queue: tagged entry overwritten");

  p_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) tag_taken |-> job.seq == tag_seq_r)
  else $error("job queue: job taken out of order or changed");
  p_kept :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) tagged_r |-> ahead_r < held_r)
  else $error("job queue: tagged job lost");
  p_level :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) level == held_r && int'(held_r) <= DEPTH)
  else $error("job queue: level differs from the jobs held");
  p_offered :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) held_r != '0 |-> ##[0:1] job_valid)
  else $error("job queue: held job not offered within a cycle");
`endif

endmodule
