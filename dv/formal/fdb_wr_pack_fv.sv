// ============================================================================
// fdb_wr_pack_fv.sv : samples into beats against tagged pixels
// ============================================================================

module fdb_wr_pack_fv
  import fdb_pkg::*;
  import fdb_back_pkg::*;
(
    input logic        i_clk,
    input logic        i_rst_n,
    input bank_t [1:0] i_bank,
    input logic        i_valid,
    input opix_t       i_pix,
    input logic        i_burst_ready,
    input logic        i_beat_ren,
    input logic        i_beat_plane,

    // Tag this pixel if none is tagged
    input logic i_tag
);

  localparam int SAMPLE_BITS = 16;
  localparam int LANES = AXI_DATA_BITS / SAMPLE_BITS;
  localparam int LANE_BITS = $clog2(LANES);
  localparam int RING_BEATS = 4 * BURST_BEATS;
  localparam int RING_BITS = $clog2(RING_BEATS);
  localparam int USED_BITS = RING_BITS + 1;

  localparam int PAIR_BITS = LANE_BITS - 1;

  typedef logic [LANE_BITS-1:0] lane_t;
  typedef logic [PAIR_BITS-1:0] pair_t;
  typedef logic [USED_BITS-1:0] used_t;
  typedef logic [SAMPLE_BITS-1:0] sample_t;

  // ==========================================================================
  // Design under test
  // ==========================================================================
  logic                       ready;
  logic   [AXI_DATA_BITS-1:0] beat_data;

  // Outputs that no property reads
  /* verilator lint_off UNUSEDSIGNAL */
  logic                       burst_valid;
  burst_t                     burst;
  /* verilator lint_on UNUSEDSIGNAL */

  fdb_wr_pack #(
      .EYE(0)
  ) u_dut (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_bank       (i_bank),
      .i_valid      (i_valid),
      .o_ready      (ready),
      .i_pix        (i_pix),
      .o_burst_valid(burst_valid),
      .i_burst_ready(i_burst_ready),
      .o_burst      (burst),
      .i_beat_ren   (i_beat_ren),
      .i_beat_plane (i_beat_plane),
      .o_beat_data  (beat_data)
  );

  // ==========================================================================
  // Luma beat model
  // ==========================================================================
  // Rows are a multiple of 16 pixels wide, so luma beat k of the pixel
  // stream holds pixels 16k to 16k + 15, pixel 16k + n in lane n. The model
  // counts the accepted pixels modulo 16 and the luma beats completed and
  // not yet read.
  logic  accept;
  logic  luma_read;
  lane_t lane_r;
  used_t owed_r;

  assign accept    = i_valid && ready;
  assign luma_read = i_beat_ren && !i_beat_plane;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      lane_r <= '0;
      owed_r <= '0;
    end else begin
      if (accept) begin
        lane_r <= lane_r + 1'b1;
      end
      owed_r <= owed_r + used_t'(accept && lane_r == lane_t'(LANES - 1)) - used_t'(luma_read);
    end
  end

  // ==========================================================================
  // CbCr beat model
  // ==========================================================================
  // Frames keep the width taken in reset and have an even height, so rows of
  // even parity carry the CbCr sites. CbCr beat k holds sites 8k to 8k + 7,
  // site 8k + n with Cb in lane 2n and Cr in lane 2n + 1.
  logic  [X_BITS-1:0] width_last_r;
  logic  [X_BITS-1:0] column_r;
  logic               odd_row_r;
  logic               site;
  logic               chroma_read;
  used_t              chroma_owed_r;

  assign site        = !odd_row_r && !column_r[0];
  assign chroma_read = i_beat_ren && i_beat_plane;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      width_last_r  <= X_BITS'(i_bank[0].job.out_width - 1'b1);
      column_r      <= '0;
      odd_row_r     <= 1'b0;
      chroma_owed_r <= '0;
    end else begin
      if (accept) begin
        column_r  <= (column_r == width_last_r) ? '0 : column_r + 1'b1;
        odd_row_r <= odd_row_r ^ (column_r == width_last_r);
      end
      chroma_owed_r <= chroma_owed_r + used_t'(accept && site && column_r[LANE_BITS-1:0] == 4'd14)
                     - used_t'(chroma_read);
    end
  end

  // ==========================================================================
  // Tagged pixel
  // ==========================================================================
  // The tag counts the luma beats ahead of the one that holds the tagged
  // pixel and the pixels accepted after it.
  logic    tagged_r;
  lane_t   tag_lane_r;
  sample_t tag_sample_r;
  used_t   ahead_r;
  logic    after_r;
  logic    tag_read;
  logic    check_r;
  lane_t   check_lane_r;
  sample_t check_sample_r;

  assign tag_read = tagged_r && luma_read && ahead_r == '0;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      tagged_r <= 1'b0;
      check_r  <= 1'b0;
    end else begin
      if (!tagged_r && accept && i_tag) begin
        tagged_r     <= 1'b1;
        tag_lane_r   <= lane_r;
        tag_sample_r <= SAMPLE_BITS'(i_pix.y);
        ahead_r      <= owed_r - used_t'(luma_read);
        after_r      <= 1'b0;
      end else if (tagged_r) begin
        if (tag_read) begin
          tagged_r <= 1'b0;
        end else if (luma_read) begin
          ahead_r <= ahead_r - 1'b1;
        end
        if (accept) begin
          after_r <= 1'b1;
        end
      end
      check_r <= tag_read;
    end
    check_lane_r   <= tag_lane_r;
    check_sample_r <= tag_sample_r;
  end

  // The CbCr tag follows one CbCr site in the same way.
  logic    ctagged_r;
  pair_t   ctag_pair_r;
  sample_t ctag_cb_r;
  sample_t ctag_cr_r;
  used_t   cahead_r;
  logic    cafter_r;
  logic    ctag_read;
  logic    ccheck_r;
  pair_t   ccheck_pair_r;
  sample_t ccheck_cb_r;
  sample_t ccheck_cr_r;

  assign ctag_read = ctagged_r && chroma_read && cahead_r == '0;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ctagged_r <= 1'b0;
      ccheck_r  <= 1'b0;
    end else begin
      if (!ctagged_r && accept && site && i_tag) begin
        ctagged_r   <= 1'b1;
        ctag_pair_r <= column_r[LANE_BITS-1:1];
        ctag_cb_r   <= SAMPLE_BITS'(i_pix.cb);
        ctag_cr_r   <= SAMPLE_BITS'(i_pix.cr);
        cahead_r    <= chroma_owed_r - used_t'(chroma_read);
        cafter_r    <= 1'b0;
      end else if (ctagged_r) begin
        if (ctag_read) begin
          ctagged_r <= 1'b0;
        end else if (chroma_read) begin
          cahead_r <= cahead_r - 1'b1;
        end
        if (accept) begin
          cafter_r <= 1'b1;
        end
      end
      ccheck_r <= ctag_read;
    end
    ccheck_pair_r <= ctag_pair_r;
    ccheck_cb_r   <= ctag_cb_r;
    ccheck_cr_r   <= ctag_cr_r;
  end

  // ==========================================================================
  // Packer state
  // ==========================================================================
  // Used by the lemmas only, which make the properties inductive. A pixel
  // waits in the input register until it is packed at x_r. A tagged pixel
  // is there until the next pixel is accepted, then in an assembly register
  // until its beat is written, then in the burst ring.
  logic    pending;
  lane_t   pack_lane;
  used_t   used;
  logic    formed;
  sample_t ring_sample;
  logic    model_ok;
  logic    tag_ok;

  assign pending = u_dut.in_valid_r;
  assign pack_lane = u_dut.x_r[LANE_BITS-1:0];
  assign used = u_dut.y_used_r;
  assign formed = used > ahead_r;
  assign ring_sample = u_dut.u_ram.g_flops.mem_r[{
    1'b0, RING_BITS'(u_dut.y_rptr_r+ahead_r)
  }][SAMPLE_BITS*tag_lane_r+:SAMPLE_BITS];

  assign model_ok = (u_dut.active_r ? u_dut.last_x_r[LANE_BITS-1:0] == '1 : u_dut.x_r == '0)
                 && lane_r == pack_lane + lane_t'(pending)
                 && owed_r == used + used_t'(pending && pack_lane == lane_t'(LANES - 1))
                 && int'(used) <= RING_BEATS
                 && u_dut.y_wptr_r == RING_BITS'(u_dut.y_rptr_r + used);

  always_comb begin
    if (!tagged_r) begin
      tag_ok = 1'b1;
    end else if (!after_r && pending) begin
      tag_ok = SAMPLE_BITS'(u_dut.in_pix_r.y) == tag_sample_r && pack_lane == tag_lane_r
            && used == ahead_r;
    end else if (!formed) begin
      tag_ok = used == ahead_r && tag_lane_r != lane_t'(LANES - 1)
            && u_dut.y_acc_r[tag_lane_r] == tag_sample_r
            && pack_lane > tag_lane_r;
    end else begin
      tag_ok = ring_sample == tag_sample_r;
    end
  end

  logic                      pack_odd;
  logic  [       X_BITS-1:0] next_column;
  logic                      next_odd;
  used_t                     cused;
  logic                      cformed;
  logic  [2*SAMPLE_BITS-1:0] ring_pair;
  logic  [2*SAMPLE_BITS-1:0] acc_pair;
  logic                      position_ok;
  logic                      chroma_ok;
  logic                      ctag_ok;

  assign pack_odd = u_dut.t_r[0];
  assign cused = u_dut.c_used_r;
  assign cformed = cused > cahead_r;
  assign ring_pair = u_dut.u_ram.g_flops.mem_r[{
    1'b1, RING_BITS'(u_dut.c_rptr_r+cahead_r)
  }][2*SAMPLE_BITS*ctag_pair_r+:2*SAMPLE_BITS];
  assign acc_pair = {u_dut.c_acc_r[2*ctag_pair_r+1], u_dut.c_acc_r[2*ctag_pair_r]};

  // The model's next column and row parity follow the pending pixel
  always_comb begin
    if (!pending) begin
      next_column = u_dut.x_r;
      next_odd    = pack_odd;
    end else if (u_dut.x_r == width_last_r) begin
      next_column = '0;
      next_odd    = !pack_odd;
    end else begin
      next_column = u_dut.x_r + 1'b1;
      next_odd    = pack_odd;
    end
  end

  assign position_ok = (u_dut.active_r ? u_dut.last_x_r == width_last_r && u_dut.last_t_r[0]
                                       : u_dut.x_r == '0 && !pack_odd)
                    && column_r == next_column && odd_row_r == next_odd;

  assign chroma_ok = chroma_owed_r == cused + used_t'(pending && !pack_odd
                                                    && pack_lane == lane_t'(14))
                  && int'(cused) <= RING_BEATS
                  && u_dut.c_wptr_r == RING_BITS'(u_dut.c_rptr_r + cused);

  always_comb begin
    if (!ctagged_r) begin
      ctag_ok = 1'b1;
    end else if (!cafter_r && pending) begin
      ctag_ok = SAMPLE_BITS'(u_dut.in_pix_r.cb) == ctag_cb_r
             && SAMPLE_BITS'(u_dut.in_pix_r.cr) == ctag_cr_r
             && !pack_odd && pack_lane == {ctag_pair_r, 1'b0} && cused == cahead_r;
    end else if (!cformed) begin
      ctag_ok = cused == cahead_r && ctag_pair_r != '1 && acc_pair == {ctag_cr_r, ctag_cb_r}
             && !pack_odd && pack_lane > {ctag_pair_r, 1'b0}
             && pack_lane <= lane_t'(14);
    end else begin
      ctag_ok = ring_pair == {ctag_cr_r, ctag_cb_r};
    end
  end

  // ==========================================================================
  // Properties
  // ==========================================================================
`ifdef FORMAL
  fdb_fv_start u_start (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n)
  );

  // Frames are a multiple of 64 pixels wide and an even number of rows
  // high, as the push checks require, and keep the width taken in reset. A
  // beat is read only once it is in the ring, as the write engine does.
  always_comb begin
    for (int bank = 0; bank < 2; bank++) begin
      assume (i_bank[bank].job.out_width[5:0] == '0 && i_bank[bank].job.out_width != '0
              && int'(i_bank[bank].job.out_width) <= MAX_WIDTH);
      assume (!i_bank[bank].job.out_height[0] && i_bank[bank].job.out_height != '0);
      if (i_rst_n) begin
        assume (X_BITS'(i_bank[bank].job.out_width - 1'b1) == width_last_r);
      end
    end
    if (i_rst_n && i_beat_ren) begin
      assume (i_beat_plane ? u_dut.c_used_r != '0 : u_dut.y_used_r != '0);
    end
  end

  always_comb begin
    if (i_rst_n) begin
      l_model : assert (model_ok);
      l_tag : assert (tag_ok);
      l_position : assert (position_ok);
      l_chroma : assert (chroma_ok);
      l_ctag : assert (ctag_ok);

      p_luma_lane :
      assert (!check_r || beat_data[SAMPLE_BITS*check_lane_r+:SAMPLE_BITS] == check_sample_r);
      p_chroma_lanes :
      assert (!ccheck_r || beat_data[2*SAMPLE_BITS*ccheck_pair_r+:2*SAMPLE_BITS]
                           == {ccheck_cr_r, ccheck_cb_r});
    end
  end
`else
  l_model :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) model_ok)
  else $error("packer: luma beats differ from the pixels accepted");
  l_tag :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) tag_ok)
  else $error("packer: tagged pixel lost before its beat was read");
  l_position :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) position_ok)
  else $error("packer: column or row parity differs from the pixels accepted");
  l_chroma :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) chroma_ok)
  else $error("packer: CbCr beats differ from the sites accepted");
  l_ctag :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ctag_ok)
  else $error("packer: tagged CbCr site lost before its beat was read");

  p_luma_lane :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    tag_read |=> beat_data[SAMPLE_BITS*check_lane_r+:SAMPLE_BITS] == check_sample_r)
  else $error("packer: luma beat read without the tagged pixel in its lane");
  p_chroma_lanes :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    ctag_read |=> beat_data[2*SAMPLE_BITS*ccheck_pair_r+:2*SAMPLE_BITS] == {ccheck_cr_r, ccheck_cb_r})
  else $error("packer: CbCr beat read without the tagged site in its lanes");
`endif

endmodule
