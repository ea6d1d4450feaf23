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
  localparam int JOB_BITS = $bits(job_t);
  localparam int PARTS = 2;
  localparam int PART_BITS = (JOB_BITS + PARTS - 1) / PARTS;
  localparam int LOW_BITS = (PARTS - 1) * PART_BITS;
  localparam int CHECK_BITS = SEQ_BITS;
  localparam int WAIT_BITS = $clog2(PARTS + 1);

  function automatic logic [PTR_BITS-1:0] ptr_add(input logic [PTR_BITS-1:0] ptr, input int offset);
    return PTR_BITS'(fdb_fv_pkg::ring_add(int'(ptr), offset, DEPTH));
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
  logic                  tag_taken;
  logic                  waiting;
  logic [ WAIT_BITS-1:0] wait_r;
  logic                  push_r;
  logic [  JOB_BITS-1:0] job_r;

  assign tag_taken = tagged_r && ahead_r == '0 && take;
  assign waiting   = held_r != '0 && !job_valid;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      held_r   <= '0;
      tagged_r <= 1'b0;
      ahead_r  <= '0;
      wait_r   <= '0;
      push_r   <= 1'b0;
    end else begin
      held_r <= held_r + LEVEL_BITS'(push) - LEVEL_BITS'(take);
      push_r <= push;

      if (!tagged_r && push && i_tag) begin
        tagged_r <= 1'b1;
        ahead_r  <= held_r - LEVEL_BITS'(take);
      end else if (tag_taken) begin
        tagged_r <= 1'b0;
      end else if (tagged_r && take) begin
        ahead_r <= ahead_r - 1'b1;
      end

      if (!waiting) begin
        wait_r <= '0;
      end else if (int'(wait_r) < PARTS) begin
        wait_r <= wait_r + 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    job_r <= i_job;
  end

  // ==========================================================================
  // Slices in flight
  // ==========================================================================
  // A slice is written part cycles after its push and read part cycles after
  // its load. A job counts in the RAM of a slice from that write until that
  // read, and the pointers of each slice must agree with this count.
  logic [PARTS-2:0] write_r;
  logic [PARTS-2:0] read_r;
  logic             head_r;

  assign write_r = u_dut.write_r;
  assign read_r  = u_dut.read_r;
  assign head_r  = u_dut.head_r;

  // The queue stores every bit of a slice alike, so the checks watch the top
  // CHECK_BITS of each slice only (the sequence number in slice 0). The
  // proof tools then drop the other bits, which keeps the proof fast.
  for (genvar part = 0; part < PARTS; part++) begin : g_part
    localparam int LSB = (PARTS - 1 - part) * PART_BITS;
    localparam int WIDTH = (part == 0) ? JOB_BITS - LSB : PART_BITS;
    localparam int TOP = LSB + WIDTH - 1;
    localparam logic [PARTS-2:0] BELOW = (PARTS - 1)'((1 << part) - 1);

    int                    pending;
    int                    gone;
    int                    loading;
    int                    stored;
    int                    index;
    logic [  PTR_BITS-1:0] rd_ptr;
    logic [  PTR_BITS-1:0] wr_ptr;
    logic [  PTR_BITS-1:0] tag_ptr;
    logic [CHECK_BITS-1:0] ram_field;
    logic [CHECK_BITS-1:0] out_field;
    logic [CHECK_BITS-1:0] in_field;
    logic [CHECK_BITS-1:0] job_field;
    logic                  tag_found;
    logic [CHECK_BITS-1:0] tag_field_r;

    // Jobs pushed but not yet written to this slice, jobs already read, and
    // jobs loaded whose read of this slice is still to come
    assign pending = $countones(write_r & BELOW);
    assign gone    = int'(head_r) + $countones(read_r & ~BELOW);
    assign loading = $countones(read_r & BELOW);
    assign stored  = int'(held_r) - pending - gone;
    assign index   = int'(ahead_r) - gone;

    assign rd_ptr    = u_dut.g_part[part].rd_ptr_r;
    assign wr_ptr    = u_dut.g_part[part].wr_ptr_r;
    assign tag_ptr   = ptr_add(rd_ptr, index);
    assign ram_field = u_dut.g_part[part].u_ram.g_flops.mem_r[tag_ptr][WIDTH-1-:CHECK_BITS];
    assign out_field = u_dut.g_part[part].u_ram.g_flops.rdata_r[WIDTH-1-:CHECK_BITS];
    assign in_field  = i_job[TOP-:CHECK_BITS];
    assign job_field = job[TOP-:CHECK_BITS];

    // The tagged slice sits in the read register once read, in the RAM once
    // written, and at the held job input in between.
    always_comb begin
      if (index < 0) begin
        tag_found = out_field == tag_field_r;
      end else if (index < stored) begin
        tag_found = ram_field == tag_field_r;
      end else begin
        tag_found = index == stored && in_field == tag_field_r;
      end
    end

    always_ff @(posedge i_clk) begin
      if (i_rst_n && !tagged_r && push && i_tag) begin
        tag_field_r <= in_field;
      end
    end

`ifdef FORMAL
    l_stored :
    assert property (@(posedge i_clk) !i_rst_n || (stored >= loading && stored <= DEPTH));
    l_pointers :
    assert property (@(posedge i_clk) !i_rst_n || wr_ptr == ptr_add(rd_ptr, stored));
    l_tag_entry :
    assert property (@(posedge i_clk) !i_rst_n || !tagged_r || tag_found);

    p_order :
    assert property (@(posedge i_clk) !i_rst_n || !tag_taken || job_field == tag_field_r);
`else
    l_stored :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) stored >= loading && stored <= DEPTH)
    else $error("job queue: slice %0d holds %0d jobs", part, stored);
    l_pointers :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) wr_ptr == ptr_add(rd_ptr, stored))
    else $error("job queue: slice %0d pointers differ from the jobs it holds", part);
    l_tag_entry :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) tagged_r |-> tag_found)
    else $error("job queue: tagged slice %0d overwritten", part);

    p_order :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) tag_taken |-> job_field == tag_field_r)
    else $error("job queue: slice %0d taken out of order or changed", part);
`endif
  end

  // ==========================================================================
  // Properties
  // ==========================================================================
`ifdef FORMAL
  fdb_fv_start u_start (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n)
  );

  // Later slices are written from the job input in the cycle after a push.
  // The control unit holds it there, which fdb_ctrl_held_fv proves.
  always_comb begin
    if (i_rst_n && push_r) begin
      assume (i_job[LOW_BITS-1:0] == job_r[LOW_BITS-1:0]);
    end
  end

  l_loading :
  assert property (@(posedge i_clk) !i_rst_n || $countones({head_r, read_r}) <= 1);
  l_pushed :
  assert property (@(posedge i_clk) !i_rst_n || write_r[0] == push_r);
  l_waiting :
  assert property (@(posedge i_clk) !i_rst_n || !waiting || wait_r == '0 ||
                   (int'(wait_r) < PARTS && read_r == (PARTS - 1)'(1 << (wait_r - 1'b1))));

  p_kept :
  assert property (@(posedge i_clk) !i_rst_n || !tagged_r || ahead_r < held_r);
  p_level :
  assert property (@(posedge i_clk) !i_rst_n || (level == held_r && int'(held_r) <= DEPTH));
  p_offered :
  assert property (@(posedge i_clk) !i_rst_n || !waiting || int'(wait_r) < PARTS);
`else
  l_loading :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $countones({head_r, read_r}) <= 1)
  else $error("job queue: more than one head loaded");

  p_kept :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) tagged_r |-> ahead_r < held_r)
  else $error("job queue: tagged job lost");
  p_level :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) level == held_r && int'(held_r) <= DEPTH)
  else $error("job queue: level differs from the jobs held");
  p_offered :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) held_r != '0 |-> ##[0:PARTS] job_valid)
  else $error("job queue: held job not offered within %0d cycles", PARTS);
`endif

endmodule
