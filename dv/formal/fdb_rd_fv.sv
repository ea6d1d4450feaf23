// ============================================================================
// fdb_rd_fv.sv : reorder buffer retire order against a tagged burst
// ============================================================================

module fdb_rd_fv
  import fdb_pkg::*;
(
    input logic        i_clk,
    input logic        i_rst_n,
    input bank_t [1:0] i_bank,
    input logic        i_rd_arready,

    // Read responses, kept legal by the slave model below
    input logic                     i_rd_rvalid,
    input logic [   RD_ID_BITS-1:0] i_rd_rid,
    input logic [AXI_DATA_BITS-1:0] i_rd_rdata,
    input logic [              1:0] i_rd_rresp,

    // Tag this burst if none is tagged, and watch this beat of it
    input logic                           i_tag,
    input logic [$clog2(BURST_BEATS)-1:0] i_beat
);

  localparam int SLOTS = RD_OUTSTANDING;
  localparam int SLOT_BITS = RD_ID_BITS;
  localparam int COUNT_BITS = SLOT_BITS + 1;
  localparam int BEAT_BITS = $clog2(BURST_BEATS);
  localparam int BLOCK_BITS = WORD_IDX_BITS - BEAT_BITS;
  localparam int STREAM_BITS = 3;
  localparam int SAMPLE_BITS = (DEPTH_BITS > PIX_BITS) ? DEPTH_BITS : PIX_BITS;
  localparam int KIND_DEPTH = 2;
  localparam int REF_STREAMS = 6;

  // Each sample of a beat is stored alike, so the data checks follow the
  // last sample of the watched beat only.
  localparam int CHECK_LSB = AXI_DATA_BITS - 16;

  typedef logic [SLOT_BITS-1:0] slot_t;
  typedef logic [BEAT_BITS-1:0] beat_t;

  // Bursts granted ahead of the one in slot, wrapping around the slots
  function automatic logic [COUNT_BITS-1:0] age_of(input slot_t slot, input slot_t oldest);
    slot_t age;
    age = slot - oldest;
    return COUNT_BITS'(age);
  endfunction

  // ==========================================================================
  // Design under test
  // ==========================================================================
  logic                                           arvalid;
  slot_t                                          arid;
  logic    [ AXI_LEN_BITS-1:0]                    arlen;
  logic                                           rready;
  logic                                           rlast;

  // Outputs that no property reads
  /* verilator lint_off UNUSEDSIGNAL */
  logic    [AXI_ADDR_BITS-1:0]                    araddr;
  logic    [              2:0]                    arsize;
  logic    [              1:0]                    arburst;
  /* verilator lint_on UNUSEDSIGNAL */
  logic    [              1:0]                    tex_wvalid;
  tex_wr_t [              1:0]                    tex_wr;
  logic    [              1:0]                    mesh_valid;
  logic    [              1:0][AXI_DATA_BITS-1:0] mesh_data;
  logic    [              1:0][     ROW_BITS-1:0] tex_lfree;
  logic    [              1:0][    CROW_BITS-1:0] tex_cfree;
  logic    [              1:0][KNOT_ROW_BITS-1:0] mesh_free;

  // Free limits a whole ring ahead of each stream's next row, so that no
  // texture or knot row waits for space. The proof cuts the streams free and
  // does not read them.
`ifdef FORMAL
  assign tex_lfree = '0;
  assign tex_cfree = '0;
  assign mesh_free = '0;
`else
  for (genvar r = 0; r < 2; r++) begin : g_free
    assign tex_lfree[r] = u_dut.g_stream[3*r].u_stream.run_row_r + ROW_BITS'(TEX_ROWS);
    assign tex_cfree[r] = u_dut.g_stream[3*r+1].u_stream.run_row_r + CROW_BITS'(TEX_CROWS);
    assign mesh_free[r] = u_dut.g_stream[6+r].u_stream.run_row_r + KNOT_ROW_BITS'(KNOT_SLOTS);
  end
`endif

  /* verilator lint_off PINCONNECTEMPTY */
  fdb_rd u_dut (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_bank       (i_bank),
      .i_isp_started('1),
      .i_isp_frame  ('0),
      .i_isp_rows   ('1),
      .o_rd_arvalid (arvalid),
      .i_rd_arready (i_rd_arready),
      .o_rd_arid    (arid),
      .o_rd_araddr  (araddr),
      .o_rd_arlen   (arlen),
      .o_rd_arsize  (arsize),
      .o_rd_arburst (arburst),
      .i_rd_rvalid  (i_rd_rvalid),
      .o_rd_rready  (rready),
      .i_rd_rid     (i_rd_rid),
      .i_rd_rdata   (i_rd_rdata),
      .i_rd_rresp   (i_rd_rresp),
      .i_rd_rlast   (rlast),
      .o_dep_valid  (),
      .i_dep_ready  ('1),
      .o_dep_data   (),
      .o_tex_wvalid (tex_wvalid),
      .o_tex_wr     (tex_wr),
      .o_tex_rows   (),
      .o_tex_crows  (),
      .i_tex_lfree  (tex_lfree),
      .i_tex_cfree  (tex_cfree),
      .o_mesh_valid (mesh_valid),
      .o_mesh_data  (mesh_data),
      .i_mesh_free  (mesh_free),
      .o_rd_err     (),
      .o_rd_err_bank(),
      .o_busy       ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // ==========================================================================
  // Slave model
  // ==========================================================================
  // Tracks each ID from its address handshake to its last beat. Beats of
  // different IDs may come in any order and interleave.
  logic  [SLOTS-1:0] issued_r;
  beat_t             sent_r   [SLOTS];
  beat_t             length_r [SLOTS];
  logic              ar_fire;
  logic              r_fire;

  assign ar_fire = arvalid && i_rd_arready;
  assign r_fire  = i_rd_rvalid && rready;
  assign rlast   = sent_r[i_rd_rid] == length_r[i_rd_rid];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      issued_r <= '0;
    end else begin
      if (r_fire && rlast) begin
        issued_r[i_rd_rid] <= 1'b0;
      end
      if (ar_fire) begin
        issued_r[arid] <= 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (r_fire) begin
      sent_r[i_rd_rid] <= sent_r[i_rd_rid] + 1'b1;
    end
    if (ar_fire) begin
      sent_r[arid]   <= '0;
      length_r[arid] <= beat_t'(arlen);
    end
  end

  // ==========================================================================
  // Tagged burst
  // ==========================================================================
  // A burst leaves the buffer beat by beat in the retire stage. The tag
  // counts the bursts granted before it that have not yet left.
  logic                    grant;
  slot_t                   alloc;
  logic                    retire;
  logic                    retire_last;
  slot_t                   retire_slot;
  beat_t                   retire_beat;
  logic                    tagged_r;
  slot_t                   tag_slot_r;
  logic  [ COUNT_BITS-1:0] ahead_r;
  beat_t                   tag_next_r;
  beat_t                   tag_last_r;
  logic  [STREAM_BITS-1:0] tag_stream_r;
  logic  [ BLOCK_BITS-1:0] tag_block_r;
  logic                    tag_retire;
  logic                    out_tag_r;
  beat_t                   out_beat_r;
  beat_t                   tag_beat_r;

  assign grant       = u_dut.grant_any;
  assign alloc       = u_dut.alloc_ptr_r;
  assign retire      = u_dut.retire_fire;
  assign retire_last = u_dut.retire_last;
  assign retire_slot = u_dut.retire_ptr_r;
  assign retire_beat = u_dut.retire_beat_r;
  assign tag_retire  = tagged_r && retire && ahead_r == '0;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      tagged_r  <= 1'b0;
      ahead_r   <= '0;
      out_tag_r <= 1'b0;
    end else begin
      if (!tagged_r && grant && i_tag && i_beat <= u_dut.stream_last_beat[u_dut.grant_index]) begin
        tagged_r     <= 1'b1;
        tag_slot_r   <= alloc;
        ahead_r      <= u_dut.count_r - COUNT_BITS'(retire && retire_last);
        tag_next_r   <= '0;
        tag_last_r   <= u_dut.stream_last_beat[u_dut.grant_index];
        tag_stream_r <= u_dut.grant_index;
        tag_block_r  <= u_dut.stream_block[u_dut.grant_index];
        tag_beat_r   <= i_beat;
      end else if (tag_retire) begin
        tag_next_r <= tag_next_r + 1'b1;
        if (tag_next_r == tag_last_r) begin
          tagged_r <= 1'b0;
        end
      end else if (tagged_r && retire && retire_last) begin
        ahead_r <= ahead_r - 1'b1;
      end
      out_tag_r <= tag_retire;
    end
    out_beat_r <= tag_next_r;
  end

  // ==========================================================================
  // Watched beat of the tagged burst
  // ==========================================================================
  // The slave's data for the watched beat and any error response of the
  // burst are kept, and checked where the beat leaves the buffer and where
  // a texture beat reaches the band port one cycle later.
  typedef logic [SAMPLE_BITS-1:0] sample_t;

  logic    tag_beat_fire;
  logic    seen_r;
  sample_t seen_data_r;
  logic    tag_err_r;
  logic    out_watch_r;
  logic    out_seen_r;
  sample_t out_expected_r;
  logic    tex_watch_r;
  logic    mesh_watch_r;
  logic    mesh_eye_r;
  logic    tex_ref_r;
  sample_t tex_expected_r;
  sample_t expected;

  assign tag_beat_fire = tagged_r && r_fire && i_rd_rid == tag_slot_r
                      && sent_r[tag_slot_r] == tag_beat_r;
  assign expected = tag_err_r ? '0 : seen_data_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      seen_r       <= 1'b0;
      tag_err_r    <= 1'b0;
      out_watch_r  <= 1'b0;
      tex_watch_r  <= 1'b0;
      mesh_watch_r <= 1'b0;
    end else begin
      if (!tagged_r && grant && i_tag) begin
        seen_r    <= 1'b0;
        tag_err_r <= 1'b0;
      end else begin
        if (tag_beat_fire) begin
          seen_r <= 1'b1;
        end
        if (tagged_r && r_fire && i_rd_rid == tag_slot_r && i_rd_rresp != AXI_RESP_OKAY) begin
          tag_err_r <= 1'b1;
        end
      end
      out_watch_r <= tag_retire && tag_next_r == tag_beat_r;
      tex_watch_r <= out_watch_r && int'(tag_stream_r) < REF_STREAMS
                  && int'(tag_stream_r) % 3 != KIND_DEPTH;
      mesh_watch_r <= out_watch_r && int'(tag_stream_r) >= REF_STREAMS;
    end
    if (tag_beat_fire) begin
      seen_data_r <= i_rd_rdata[CHECK_LSB+:SAMPLE_BITS];
    end
    out_seen_r     <= seen_r;
    out_expected_r <= expected;
    tex_ref_r      <= int'(tag_stream_r) >= 3;
    mesh_eye_r     <= tag_stream_r[0];
    tex_expected_r <= out_expected_r;
  end

  // ==========================================================================
  // Slot state of the buffer
  // ==========================================================================
  // Used by the lemmas only, which make the properties inductive
  logic    [SLOTS-1:0] held;
  logic    [SLOTS-1:0] ar_waiting;
  logic    [SLOTS-1:0] in_flight;
  logic    [SLOTS-1:0] slot_ok;
  logic                ptr_ok;
  logic                retire_ok;
  logic                beat_ok;
  logic                tag_ok;
  logic                arrived;
  logic                watch_in_flight;
  sample_t             watch_stored;
  logic                data_ok;
  logic                err_ok;

  always_comb begin
    for (int s = 0; s < SLOTS; s++) begin
      held[s]       = age_of(slot_t'(s), retire_slot) < u_dut.count_r;
      ar_waiting[s] = u_dut.arvalid_r && u_dut.arid_r == slot_t'(s);
      in_flight[s]  = u_dut.beat_valid_r && u_dut.beat_id_r == slot_t'(s);
      if (!held[s]) begin
        slot_ok[s] = !issued_r[s] && !u_dut.done_r[s] && u_dut.fill_beat_r[s] == '0 && !ar_waiting[s];
      end else if (ar_waiting[s]) begin
        slot_ok[s] = !issued_r[s] && !u_dut.done_r[s] && u_dut.fill_beat_r[s] == '0
                  && u_dut.meta_last_r[s] == u_dut.arlast_r;
      end else if (issued_r[s]) begin
        slot_ok[s] = !u_dut.done_r[s] && length_r[s] == u_dut.meta_last_r[s]
                  && u_dut.fill_beat_r[s] + beat_t'(in_flight[s]) == sent_r[s]
                  && (!in_flight[s] || !u_dut.beat_last_r);
      end else begin
        slot_ok[s] = in_flight[s] ? (u_dut.beat_last_r && !u_dut.done_r[s])
                                  : (u_dut.done_r[s] && u_dut.fill_beat_r[s] == '0);
      end
    end
  end

  assign ptr_ok = int'(u_dut.count_r) <= SLOTS
               && alloc == retire_slot + slot_t'(u_dut.count_r)
               && (!u_dut.arvalid_r || (u_dut.count_r != '0 && u_dut.arid_r == alloc - 1'b1));

  assign retire_ok = (retire_beat == '0 || u_dut.done_r[retire_slot])
                  && retire_beat <= u_dut.meta_last_r[retire_slot];

  assign beat_ok = !u_dut.beat_valid_r
                || (held[u_dut.beat_id_r] && !ar_waiting[u_dut.beat_id_r]
                    && u_dut.beat_last_r == (u_dut.fill_beat_r[u_dut.beat_id_r]
                                             == u_dut.meta_last_r[u_dut.beat_id_r]));

  assign tag_ok = !tagged_r || (held[tag_slot_r] && ahead_r == age_of(
      tag_slot_r, retire_slot
  ) && u_dut.meta_last_r[tag_slot_r] == tag_last_r && u_dut.meta_stream_r[tag_slot_r] ==
      tag_stream_r && u_dut.meta_block_r[tag_slot_r] == tag_block_r &&
      tag_next_r == ((ahead_r == '0) ? retire_beat : '0));

  assign arrived = held[tag_slot_r] && !ar_waiting[tag_slot_r]
                && (!issued_r[tag_slot_r] || sent_r[tag_slot_r] > tag_beat_r);
  assign watch_in_flight = in_flight[tag_slot_r] && u_dut.fill_beat_r[tag_slot_r] == tag_beat_r;

  assign watch_stored = watch_in_flight ? u_dut.beat_data_r[CHECK_LSB+:SAMPLE_BITS]
                                         : u_dut.u_rob.g_flops.mem_r[{tag_slot_r, tag_beat_r}][
                                           CHECK_LSB+:SAMPLE_BITS];

  assign data_ok = !tagged_r || (seen_r == arrived && tag_beat_r <= tag_last_r
      && (!issued_r[tag_slot_r] || sent_r[tag_slot_r] <= tag_last_r)
      && (!seen_r || watch_stored == seen_data_r));

  assign err_ok = !tagged_r || tag_err_r == (u_dut.err_r[tag_slot_r]
                                             || (in_flight[tag_slot_r] && u_dut.beat_err_r));

  // ==========================================================================
  // Properties
  // ==========================================================================
`ifdef FORMAL
  fdb_fv_start u_start (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n)
  );

  always_comb begin
    if (i_rd_rvalid) begin
      assume (rready && issued_r[i_rd_rid]);
    end
  end

  // Checked in the current cycle, so that the lemmas of one cycle carry the
  // induction step
  always_comb begin
    if (i_rst_n) begin
      l_slots : assert (&slot_ok);
      l_pointers : assert (ptr_ok);
      l_retire : assert (retire_ok);
      l_beat : assert (beat_ok);
      l_tag : assert (tag_ok);
      l_data : assert (data_ok);
      l_err : assert (err_ok);
      l_watch : assert (!out_watch_r || (out_tag_r && out_seen_r));

      p_ar_free : assert (!ar_fire || !issued_r[arid]);
      p_retire_wait : assert (!tagged_r || !retire || ahead_r == '0 || retire_slot != tag_slot_r);
      p_retire_order :
      assert (!tag_retire || (retire_slot == tag_slot_r && retire_beat == tag_next_r
                              && retire_last == (tag_next_r == tag_last_r)));
      p_retire_arrived : assert (!tag_retire || !issued_r[tag_slot_r]);
      p_no_reuse : assert (!grant || !tagged_r || alloc != tag_slot_r);
      p_out_word :
      assert (!out_tag_r || (u_dut.out_valid_r && u_dut.out_stream_r == tag_stream_r
                             && u_dut.out_word_r == {tag_block_r, out_beat_r}));
      p_beat_data :
      assert (!out_watch_r || u_dut.out_samples[CHECK_LSB+:SAMPLE_BITS] == out_expected_r);
      p_tex_data :
      assert (!tex_watch_r || (tex_wvalid[tex_ref_r]
          && tex_wr[tex_ref_r].data[TWORD_BITS-1-:PIX_BITS] == PIX_BITS'(tex_expected_r)));
      p_mesh_data :
      assert (!mesh_watch_r || (mesh_valid[mesh_eye_r]
          && mesh_data[mesh_eye_r][CHECK_LSB+:SAMPLE_BITS] == tex_expected_r));
    end
  end
`else
  l_slots :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) &slot_ok)
  else $error("read engine: slot state differs from the slave's view");
  l_pointers :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ptr_ok)
  else $error("read engine: pointers differ from the bursts outstanding");
  l_retire :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) retire_ok)
  else $error("read engine: retire beat beyond its burst");
  l_beat :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) beat_ok)
  else $error("read engine: registered beat for a slot not waiting for it");
  l_tag :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) tag_ok)
  else $error("read engine: tagged burst differs from its slot");

  p_ar_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ar_fire |-> !issued_r[arid])
  else $error("read engine: ID reused while its burst is outstanding");
  p_retire_wait :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    tagged_r && retire && ahead_r != '0 |-> retire_slot != tag_slot_r)
  else $error("read engine: burst left before an earlier one");
  p_retire_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    tag_retire |-> retire_slot == tag_slot_r && retire_beat == tag_next_r
                   && retire_last == (tag_next_r == tag_last_r))
  else $error("read engine: beat left out of order, twice or not at all");
  p_retire_arrived :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) tag_retire |-> !issued_r[tag_slot_r])
  else $error("read engine: beat left before its burst arrived");
  p_no_reuse :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    grant && tagged_r |-> alloc != tag_slot_r)
  else $error("read engine: slot reused before its last beat left");
  p_out_word :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    out_tag_r |-> u_dut.out_valid_r && u_dut.out_stream_r == tag_stream_r
                  && u_dut.out_word_r == {tag_block_r, out_beat_r})
  else $error("read engine: beat delivered with the wrong stream or word");
  l_data :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) data_ok)
  else $error("read engine: watched beat differs from the slave's data in the buffer");
  l_err :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) err_ok)
  else $error("read engine: error flag of the tagged burst differs from its responses");
  p_beat_data :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    tag_retire && tag_next_r == tag_beat_r |-> seen_r ##1
        u_dut.out_samples[CHECK_LSB+:SAMPLE_BITS] == $past(
      expected
  ))
  else $error("read engine: beat left with data other than its own");
  p_tex_data :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    tag_retire && tag_next_r == tag_beat_r && int'(tag_stream_r) < REF_STREAMS
        && int'(tag_stream_r) % 3 != KIND_DEPTH |=> ##1
        tex_wvalid[tex_ref_r]
        && tex_wr[tex_ref_r].data[TWORD_BITS-1-:PIX_BITS] == PIX_BITS'($past(
      expected, 2
  )))
  else $error("read engine: texture beat written to the band with data other than its own");
  p_mesh_data :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    tag_retire && tag_next_r == tag_beat_r && int'(tag_stream_r) >= REF_STREAMS |=> ##1
        mesh_valid[$past(
      tag_stream_r[0], 2
  )] && mesh_data[$past(
      tag_stream_r[0], 2
  )][CHECK_LSB+:SAMPLE_BITS] == $past(
      expected, 2
  ))
  else $error("read engine: knot beat delivered with data other than its own");
`endif

endmodule
