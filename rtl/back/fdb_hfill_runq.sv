// ============================================================================
// fdb_hfill_runq.sv : run table queue with look-ahead output
// ============================================================================

module fdb_hfill_runq #(
    parameter int WIDTH = 48,
    parameter int DEPTH = 1024
) (
    input  logic             i_clk,
    input  logic             i_rst_n,
    input  logic             i_push,
    output logic             o_space,
    input  logic [WIDTH-1:0] i_data,
    output logic             o_valid,
    input  logic             i_pop,
    output logic [WIDTH-1:0] o_data
);

  localparam int ADDR_BITS = $clog2(DEPTH);
  localparam int USED_BITS = ADDR_BITS + 1;
  localparam int HEAD = 3;
  localparam int HEAD_BITS = $clog2(HEAD + 1);

  // ==========================================================================
  // Storage
  // ==========================================================================
  logic [ADDR_BITS-1:0] wptr_r;
  logic [ADDR_BITS-1:0] rptr_r;
  logic [USED_BITS-1:0] used_r;
  logic                 ram_read;
  logic [    WIDTH-1:0] ram_data;

  fdb_ram_1r1w #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) u_ram (
      .i_clk  (i_clk),
      .i_wen  (i_push),
      .i_waddr(wptr_r),
      .i_wdata(i_data),
      .i_ren  (ram_read),
      .i_raddr(rptr_r),
      .o_rdata(ram_data)
  );

  assign o_space = (int'(used_r) < DEPTH);

  // ==========================================================================
  // Head registers
  // ==========================================================================
  // Entries are read ahead into a few registers so that the head is ready
  // in the cycle it is needed. The queue is filled a full row ahead of use.
  logic [     HEAD-1:0][WIDTH-1:0] head_r;
  logic [HEAD_BITS-1:0]            head_level_r;
  logic                            read_r;

  assign ram_read = (used_r != '0) && ((int'(head_level_r) + int'(read_r)) < HEAD);
  assign o_valid  = (head_level_r != '0);
  assign o_data   = head_r[0];

  // The push comes late from the blender's output, so it only selects
  // between the two counts. Both are kept through synthesis, which would
  // otherwise merge them back into one add behind the push.
  (* keep *)logic [USED_BITS-1:0] used_kept;
  (* keep *)logic [USED_BITS-1:0] used_pushed;

  assign used_kept   = used_r - USED_BITS'(ram_read);
  assign used_pushed = used_r + USED_BITS'(!ram_read);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wptr_r       <= '0;
      rptr_r       <= '0;
      used_r       <= '0;
      head_level_r <= '0;
      read_r       <= 1'b0;
    end else begin
      read_r <= ram_read;
      if (i_push) begin
        wptr_r <= (int'(wptr_r) == DEPTH - 1) ? '0 : wptr_r + 1'b1;
      end
      if (ram_read) begin
        rptr_r <= (int'(rptr_r) == DEPTH - 1) ? '0 : rptr_r + 1'b1;
      end
      used_r       <= i_push ? used_pushed : used_kept;
      head_level_r <= head_level_r + HEAD_BITS'(read_r) - HEAD_BITS'(i_pop && o_valid);
    end
  end

  // The pop comes late, so both next heads are formed first, kept through
  // synthesis, and the pop only selects between them.
  (* keep *)logic [HEAD-1:0][WIDTH-1:0] head_kept;
  (* keep *)logic [HEAD-1:0][WIDTH-1:0] head_popped;

  always_comb begin
    for (int k = 0; k < HEAD; k++) begin
      head_kept[k]   = (read_r && (int'(head_level_r) == k)) ? ram_data : head_r[k];
      head_popped[k] = (k < HEAD - 1) ? head_r[(k+1)%HEAD] : head_r[k];
      if (read_r && (int'(head_level_r) - 1 == k)) begin
        head_popped[k] = ram_data;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    head_r <= i_pop ? head_popped : head_kept;
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================
`ifndef SYNTHESIS
  a_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_push |-> o_space)
  else $error("run queue overflow");
  a_no_underflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_pop |-> o_valid)
  else $error("run record needed before it was ready");
`endif

endmodule
