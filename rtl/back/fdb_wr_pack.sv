// ============================================================================
// fdb_wr_pack.sv : eye pixel packer and burst buffer
// ============================================================================

module fdb_wr_pack
  import fdb_pkg::*;
  import fdb_back_pkg::*;
#(
    parameter int EYE = 0
) (
    input  logic                       i_clk,
    input  logic                       i_rst_n,
    input  bank_t  [              1:0] i_bank,
    input  logic                       i_valid,
    output logic                       o_ready,
    input  opix_t                      i_pix,
    output logic                       o_burst_valid,
    input  logic                       i_burst_ready,
    output burst_t                     o_burst,
    input  logic                       i_beat_ren,
    input  logic                       i_beat_plane,
    output logic   [AXI_DATA_BITS-1:0] o_beat_data
);

  localparam int RING_BEATS = 4 * BURST_BEATS;
  localparam int RING_BITS = $clog2(RING_BEATS);
  localparam int USED_BITS = RING_BITS + 1;
  localparam int SAMPLE_BITS = 16;
  localparam int BEAT_SAMPLES = AXI_DATA_BITS / SAMPLE_BITS;
  localparam int DESC_DEPTH = 16;
  localparam int PLANE_Y = int'(PLANE_E0_Y) + 2 * EYE;
  localparam int PLANE_C = int'(PLANE_E0_C) + 2 * EYE;

  // ==========================================================================
  // Frame state
  // ==========================================================================
  logic  [     SEQ_BITS-1:0] frame_r;
  logic                      active_r;
  logic  [       X_BITS-1:0] last_x_r;
  logic  [     DIM_BITS-1:0] last_t_r;
  logic  [       X_BITS-1:0] x_r;
  logic  [     DIM_BITS-1:0] t_r;
  logic  [             31:0] y_stride_r;
  logic  [             31:0] c_stride_r;
  logic  [AXI_ADDR_BITS-1:0] y_row_r;
  logic  [AXI_ADDR_BITS-1:0] c_row_r;
  logic  [AXI_ADDR_BITS-1:0] y_addr_r;
  logic  [AXI_ADDR_BITS-1:0] c_addr_r;
  logic  [AXI_ADDR_BITS-1:0] y_next_row_r;
  logic  [AXI_ADDR_BITS-1:0] c_next_row_r;
  // Only a few fields of the bank are read here.
  /* verilator lint_off UNUSEDSIGNAL */
  bank_t                     bank;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                      start;
  logic                      fire;
  logic                      pack_ready;
  logic                      in_valid_r;
  opix_t                     in_pix_r;
  logic                      row_end;
  logic                      frame_end;

  assign bank      = i_bank[frame_r[0]];
  assign start     = !active_r && bank.valid && (bank.job.seq == frame_r);
  assign row_end   = (x_r == last_x_r);
  assign frame_end = row_end && (t_r == last_t_r);

  // ==========================================================================
  // Beat assembly
  // ==========================================================================
  logic [BEAT_SAMPLES-2:0][SAMPLE_BITS-1:0] y_acc_r;
  logic [BEAT_SAMPLES-3:0][SAMPLE_BITS-1:0] c_acc_r;
  logic                                     chroma_site;
  logic                                     y_beat_done;
  logic                                     c_beat_done;
  logic                                     y_burst_done;
  logic                                     c_burst_done;
  logic                                     c_row_end;
  logic [             2:0]                  beat_in_burst;

  assign chroma_site   = !t_r[0] && !x_r[0];
  assign beat_in_burst = x_r[6:4];
  assign y_beat_done   = fire && (x_r[3:0] == 4'd15);
  assign c_beat_done   = fire && chroma_site && (x_r[3:0] == 4'd14);
  assign c_row_end     = (x_r == last_x_r - 1'b1);
  assign y_burst_done  = y_beat_done && ((beat_in_burst == 3'd7) || row_end);
  assign c_burst_done  = c_beat_done && ((beat_in_burst == 3'd7) || c_row_end);

  always_ff @(posedge i_clk) begin
    if (fire) begin
      y_acc_r[x_r[3:0]] <= SAMPLE_BITS'(in_pix_r.y);
      if (chroma_site && (x_r[3:0] != 4'd14)) begin
        c_acc_r[2*x_r[3:1]]   <= SAMPLE_BITS'(in_pix_r.cb);
        c_acc_r[2*x_r[3:1]+1] <= SAMPLE_BITS'(in_pix_r.cr);
      end
    end
  end

  // ==========================================================================
  // Burst buffer
  // ==========================================================================
  // Luma beats use the lower half of the RAM and CbCr beats the upper half.
  // The last luma and the last CbCr beat of a group fall on different pixels
  // (x = 15 and x = 14 mod 16), so one write port is enough.
  logic [    RING_BITS-1:0] y_wptr_r;
  logic [    RING_BITS-1:0] c_wptr_r;
  logic [    RING_BITS-1:0] y_rptr_r;
  logic [    RING_BITS-1:0] c_rptr_r;
  logic [    USED_BITS-1:0] y_used_r;
  logic [    USED_BITS-1:0] c_used_r;
  logic                     ram_wen;
  logic [      RING_BITS:0] ram_waddr;
  logic [AXI_DATA_BITS-1:0] ram_wdata;
  logic [      RING_BITS:0] ram_raddr;
  logic                     y_read;
  logic                     c_read;

  assign ram_wen = y_beat_done || c_beat_done;
  assign ram_waddr = y_beat_done ? {1'b0, y_wptr_r} : {1'b1, c_wptr_r};
  assign ram_wdata = y_beat_done ? {SAMPLE_BITS'(in_pix_r.y), y_acc_r}
                                 : {SAMPLE_BITS'(in_pix_r.cr), SAMPLE_BITS'(in_pix_r.cb), c_acc_r};
  assign ram_raddr = i_beat_plane ? {1'b1, c_rptr_r} : {1'b0, y_rptr_r};
  assign y_read = i_beat_ren && !i_beat_plane;
  assign c_read = i_beat_ren && i_beat_plane;

  fdb_ram_1r1w #(
      .WIDTH(AXI_DATA_BITS),
      .DEPTH(2 * RING_BEATS)
  ) u_ram (
      .i_clk  (i_clk),
      .i_wen  (ram_wen),
      .i_waddr(ram_waddr),
      .i_wdata(ram_wdata),
      .i_ren  (i_beat_ren),
      .i_raddr(ram_raddr),
      .o_rdata(o_beat_data)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      y_wptr_r <= '0;
      c_wptr_r <= '0;
      y_rptr_r <= '0;
      c_rptr_r <= '0;
      y_used_r <= '0;
      c_used_r <= '0;
    end else begin
      if (y_beat_done) begin
        y_wptr_r <= y_wptr_r + 1'b1;
      end
      if (c_beat_done) begin
        c_wptr_r <= c_wptr_r + 1'b1;
      end
      if (y_read) begin
        y_rptr_r <= y_rptr_r + 1'b1;
      end
      if (c_read) begin
        c_rptr_r <= c_rptr_r + 1'b1;
      end
      y_used_r <= y_used_r + USED_BITS'(y_beat_done) - USED_BITS'(y_read);
      c_used_r <= c_used_r + USED_BITS'(c_beat_done) - USED_BITS'(c_read);
    end
  end

  // ==========================================================================
  // Burst descriptors
  // ==========================================================================
  burst_t       desc;
  logic         desc_ready;
  /* verilator lint_off UNUSEDSIGNAL */
  logic   [4:0] desc_level;
  /* verilator lint_on UNUSEDSIGNAL */

  always_comb begin
    desc           = '0;
    desc.chroma    = c_burst_done;
    desc.len       = beat_in_burst;
    desc.addr      = c_burst_done ? c_addr_r : y_addr_r;
    desc.row       = t_r;
    desc.seq       = frame_r;
    desc.row_end   = y_burst_done && row_end;
    desc.frame_end = y_burst_done && frame_end;
  end

  fdb_fifo #(
      .WIDTH($bits(burst_t)),
      .DEPTH(DESC_DEPTH)
  ) u_desc_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(y_burst_done || c_burst_done),
      .o_ready(desc_ready),
      .i_data (desc),
      .o_valid(o_burst_valid),
      .i_ready(i_burst_ready),
      .o_data (o_burst),
      .o_level(desc_level)
  );

  // ==========================================================================
  // Input acceptance
  // ==========================================================================
  // Pixels pass through one register so that the port's valid does not fan
  // out into the packer in its own cycle.
  assign pack_ready = active_r && desc_ready
                   && (int'(y_used_r) < RING_BEATS) && (int'(c_used_r) < RING_BEATS);
  assign fire = in_valid_r && pack_ready;
  assign o_ready = i_rst_n && (!in_valid_r || pack_ready);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      in_valid_r <= 1'b0;
    end else if (o_ready) begin
      in_valid_r <= i_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    if (o_ready && i_valid) begin
      in_pix_r <= i_pix;
    end
  end

  // ==========================================================================
  // Position and addresses
  // ==========================================================================
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      frame_r  <= '0;
      active_r <= 1'b0;
      x_r      <= '0;
      t_r      <= '0;
    end else begin
      if (start) begin
        active_r <= 1'b1;
        x_r      <= '0;
        t_r      <= '0;
      end else if (fire) begin
        if (frame_end) begin
          active_r <= 1'b0;
          frame_r  <= frame_r + 1'b1;
        end
        if (row_end) begin
          x_r <= '0;
          t_r <= t_r + 1'b1;
        end else begin
          x_r <= x_r + 1'b1;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (start) begin
      last_x_r   <= X_BITS'(bank.job.out_width - 1'b1);
      last_t_r   <= bank.job.out_height - 1'b1;
      y_stride_r <= bank.job.plane[PLANE_Y].stride;
      c_stride_r <= bank.job.plane[PLANE_C].stride;
      y_row_r    <= bank.job.plane[PLANE_Y].addr;
      c_row_r    <= bank.job.plane[PLANE_C].addr;
      y_addr_r   <= bank.job.plane[PLANE_Y].addr;
      c_addr_r   <= bank.job.plane[PLANE_C].addr;
    end else begin
      if (y_burst_done) begin
        if (row_end) begin
          y_row_r  <= y_next_row_r;
          y_addr_r <= y_next_row_r;
        end else begin
          y_addr_r <= y_addr_r + AXI_ADDR_BITS'(BURST_BYTES);
        end
      end
      if (c_burst_done) begin
        if (c_row_end) begin
          c_row_r  <= c_next_row_r;
          c_addr_r <= c_next_row_r;
        end else begin
          c_addr_r <= c_addr_r + AXI_ADDR_BITS'(BURST_BYTES);
        end
      end
    end
  end

  // Next row addresses
  // The stride is added in two halves over two cycles, well ahead of its use,
  // because a 40-bit add into the row registers misses the clock. The sum is
  // stale for two cycles after a frame start or a row step, and the next row
  // end is at least 64 pixels away.
  localparam int LOW_BITS = AXI_ADDR_BITS / 2;
  localparam int HIGH_BITS = AXI_ADDR_BITS - LOW_BITS;

  logic [LOW_BITS:0] y_low_r;
  logic [LOW_BITS:0] c_low_r;

  always_ff @(posedge i_clk) begin
    y_low_r <= {1'b0, y_row_r[LOW_BITS-1:0]} + (LOW_BITS + 1)'(y_stride_r[LOW_BITS-1:0]);
    c_low_r <= {1'b0, c_row_r[LOW_BITS-1:0]} + (LOW_BITS + 1)'(c_stride_r[LOW_BITS-1:0]);
    y_next_row_r <= {
      y_row_r[AXI_ADDR_BITS-1:LOW_BITS] + HIGH_BITS'(y_stride_r[31:LOW_BITS])
          + HIGH_BITS'(y_low_r[LOW_BITS]),
      y_low_r[LOW_BITS-1:0]
    };
    c_next_row_r <= {
      c_row_r[AXI_ADDR_BITS-1:LOW_BITS] + HIGH_BITS'(c_stride_r[31:LOW_BITS])
          + HIGH_BITS'(c_low_r[LOW_BITS]),
      c_low_r[LOW_BITS-1:0]
    };
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================
`ifndef SYNTHESIS
  a_y_next_row :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (!start && y_burst_done && row_end) |-> y_next_row_r == y_row_r + AXI_ADDR_BITS'(y_stride_r))
  else $error("luma row address stepped from a stale sum");
  a_c_next_row :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (!start && c_burst_done && c_row_end) |-> c_next_row_r == c_row_r + AXI_ADDR_BITS'(c_stride_r))
  else $error("chroma row address stepped from a stale sum");
  a_in_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (i_valid && !o_ready) |=> i_valid)
  else $error("pixel valid dropped before the transfer");
  a_in_payload :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (i_valid && !o_ready) |=> $stable(i_pix))
  else $error("pixel changed while stalled");
  a_y_used :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) int'(y_used_r) <= RING_BEATS)
  else $error("luma ring overflow");
  a_c_used :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) int'(c_used_r) <= RING_BEATS)
  else $error("chroma ring overflow");
  a_y_underflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) y_read |-> (y_used_r != '0))
  else $error("luma beat read from an empty ring");
  a_c_underflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) c_read |-> (c_used_r != '0))
  else $error("chroma beat read from an empty ring");
  a_one_push :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(y_burst_done && c_burst_done))
  else $error("two bursts completed in one cycle");
  a_no_fire_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !active_r |-> !fire)
  else $error("pixel packed outside a frame");
`endif

endmodule
