// ============================================================================
// fdb_wr_pack_fv.sv : luma samples into beats against a tagged pixel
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

  typedef logic [LANE_BITS-1:0] lane_t;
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

  // ==========================================================================
  // Packer state
  // ==========================================================================
  // Used by the lemmas only, which make the property inductive. A pixel
  // waits in the input register until it is packed at x_r. The tagged pixel
  // is there until the next pixel is accepted, then in the luma assembly
  // register until its beat is written, then in the burst ring.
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

  // ==========================================================================
  // Properties
  // ==========================================================================
`ifdef FORMAL
  fdb_fv_start u_start (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n)
  );

  // Frames are a multiple of 64 pixels wide, and a beat is read only once
  // it is in the ring, as the write engine does.
  always_comb begin
    for (int bank = 0; bank < 2; bank++) begin
      assume (i_bank[bank].job.width[5:0] == '0 && i_bank[bank].job.width != '0
              && int'(i_bank[bank].job.width) <= MAX_WIDTH);
    end
    if (i_rst_n && i_beat_ren) begin
      assume (i_beat_plane ? u_dut.c_used_r != '0 : u_dut.y_used_r != '0);
    end
  end

  always_comb begin
    if (i_rst_n) begin
      l_model : assert (model_ok);
      l_tag : assert (tag_ok);

      p_luma_lane :
      assert (!check_r || beat_data[SAMPLE_BITS*check_lane_r+:SAMPLE_BITS] == check_sample_r);
    end
  end
`else
  l_model :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) model_ok)
  else $error("packer: luma beats differ from the pixels accepted");
  l_tag :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) tag_ok)
  else $error("packer: tagged pixel lost before its beat was read");

  p_luma_lane :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    tag_read |=> beat_data[SAMPLE_BITS*check_lane_r+:SAMPLE_BITS] == check_sample_r)
  else $error("packer: luma beat read without the tagged pixel in its lane");
`endif

endmodule
