// ============================================================================
// fdb_rd_fv.sv : read engine IDs and retire order against a tagged burst
// ============================================================================

module fdb_rd_fv
  import fdb_pkg::*;
#(
    parameter int IDS = RD_OUTSTANDING
) (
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

  localparam int ID_BITS = $clog2(IDS);
  localparam int ORDERS = 2 * IDS;
  localparam int ORDER_BITS = $clog2(ORDERS);
  localparam int COUNT_BITS = ORDER_BITS + 1;
  localparam int BEAT_BITS = $clog2(BURST_BEATS);
  localparam int HALF_BITS = BEAT_BITS - 1;
  localparam int BLOCK_BITS = WORD_IDX_BITS - BEAT_BITS;
  localparam int STREAM_BITS = 4;
  localparam int SAMPLE_BITS = (DEPTH_BITS > PIX_BITS) ? DEPTH_BITS : PIX_BITS;
  localparam int KIND_DEPTH = 2;
  localparam int REF_STREAMS = 6;
  localparam int POSE_STREAM = 8;

  // Each sample of a beat is stored alike, so the data checks follow the
  // last sample of the watched beat only.
  localparam int CHECK_LSB = AXI_DATA_BITS - 16;

  typedef logic [ID_BITS-1:0] id_t;
  typedef logic [ORDER_BITS-1:0] entry_t;
  typedef logic [BEAT_BITS-1:0] beat_t;
  typedef logic [HALF_BITS-1:0] half_t;

  // Entries granted ahead of this one, wrapping around the order table
  function automatic logic [COUNT_BITS-1:0] age_of(input entry_t entry, input entry_t oldest);
    entry_t age;
    age = entry - oldest;
    return COUNT_BITS'(age);
  endfunction

  // Last beat held by the lower entry of a burst
  function automatic half_t lower_last(input beat_t last);
    return last[BEAT_BITS-1] ? '1 : last[HALF_BITS-1:0];
  endfunction

  // ==========================================================================
  // Design under test
  // ==========================================================================
  logic                                           arvalid;
  logic    [   RD_ID_BITS-1:0]                    arid_port;
  id_t                                            arid;
  id_t                                            rid;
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
  logic                                           pose_valid;
  logic    [AXI_DATA_BITS-1:0]                    pose_data;
  logic                                           pose_err;
  /* verilator lint_off UNUSEDSIGNAL */
  logic                                           pose_ref;
  logic                                           pose_beat;
  /* verilator lint_on UNUSEDSIGNAL */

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
  fdb_rd #(
      .IDS(IDS)
  ) u_dut (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_bank       (i_bank),
      .i_isp_started('1),
      .i_isp_frame  ('0),
      .i_isp_rows   ('1),
      .o_rd_arvalid (arvalid),
      .i_rd_arready (i_rd_arready),
      .o_rd_arid    (arid_port),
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
      .o_pose_valid (pose_valid),
      .o_pose_ref   (pose_ref),
      .o_pose_beat  (pose_beat),
      .o_pose_data  (pose_data),
      .o_pose_err   (pose_err),
      .i_pose_free  ('0),
      .o_rd_err     (),
      .o_rd_err_bank(),
      .o_busy       (),
      .o_stream_frames()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // ==========================================================================
  // Slave model
  // ==========================================================================
  // Tracks each ID from its address handshake to its last beat. Beats of
  // different IDs may come in any order and interleave.
  logic  [IDS-1:0] issued_r;
  beat_t           sent_r   [IDS];
  beat_t           length_r [IDS];
  logic            ar_fire;
  logic            r_fire;

  assign arid    = id_t'(arid_port);
  assign rid     = id_t'(i_rd_rid);
  assign ar_fire = arvalid && i_rd_arready;
  assign r_fire  = i_rd_rvalid && rready;
  assign rlast   = sent_r[rid] == length_r[rid];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      issued_r <= '0;
    end else begin
      if (r_fire && rlast) begin
        issued_r[rid] <= 1'b0;
      end
      if (ar_fire) begin
        issued_r[arid] <= 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (r_fire) begin
      sent_r[rid] <= sent_r[rid] + 1'b1;
    end
    if (ar_fire) begin
      sent_r[arid]   <= '0;
      length_r[arid] <= beat_t'(arlen);
    end
  end

  // ==========================================================================
  // Grants
  // ==========================================================================
  // The burst length of each ID and the ID of each order entry, as granted
  logic           grant;
  id_t            grant_id;
  beat_t          grant_last;
  logic           grant_upper;
  entry_t         alloc;
  entry_t         alloc_next;
  logic           retire;
  logic           retire_last;
  entry_t         retire_entry;
  half_t          retire_beat;
  beat_t          burst_last_r[IDS];
  id_t            owner_r     [ORDERS];

  assign grant        = u_dut.grant_any;
  assign grant_id     = u_dut.id_index;
  assign grant_last   = u_dut.grant_last;
  assign grant_upper  = grant_last[BEAT_BITS-1];
  assign alloc        = u_dut.alloc_ptr_r;
  assign alloc_next   = alloc + 1'b1;
  assign retire       = u_dut.retire_fire;
  assign retire_last  = u_dut.retire_last;
  assign retire_entry = u_dut.retire_ptr_r;
  assign retire_beat  = u_dut.retire_beat_r;

  always_ff @(posedge i_clk) begin
    if (grant) begin
      burst_last_r[grant_id] <= grant_last;
      owner_r[alloc]         <= grant_id;
      if (grant_upper) begin
        owner_r[alloc_next] <= grant_id;
      end
    end
  end

  // ==========================================================================
  // Tagged burst
  // ==========================================================================
  // A burst leaves the buffer beat by beat in the retire stage. The tag
  // counts the entries granted before it that have not yet left, and follows
  // its ID until the slave returns RLAST.
  logic                    tagged_r;
  logic                    tag_pending_r;
  id_t                     tag_id_r;
  entry_t                  tag_entry_r;
  entry_t                  tag_upper_entry;
  entry_t                  tag_current;
  logic                    tag_upper_r;
  logic  [ COUNT_BITS-1:0] ahead_r;
  beat_t                   tag_next_r;
  beat_t                   tag_last_r;
  logic  [STREAM_BITS-1:0] tag_stream_r;
  logic  [ BLOCK_BITS-1:0] tag_block_r;
  logic                    tag_grant;
  logic                    tag_retire;
  logic                    tag_entry_end;
  logic                    tag_rlast;
  logic                    out_tag_r;
  beat_t                   out_beat_r;
  beat_t                   tag_beat_r;

  assign tag_grant       = !tagged_r && grant && i_tag && i_beat <= grant_last;
  assign tag_retire      = tagged_r && retire && ahead_r == '0;
  assign tag_upper_entry = tag_entry_r + 1'b1;
  assign tag_current     = tag_next_r[BEAT_BITS-1] ? tag_upper_entry : tag_entry_r;
  assign tag_entry_end   = (tag_upper_r && !tag_next_r[BEAT_BITS-1]) ?
                           (tag_next_r[HALF_BITS-1:0] == '1) : (tag_next_r == tag_last_r);
  assign tag_rlast       = tag_pending_r && r_fire && rid == tag_id_r && rlast;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      tagged_r      <= 1'b0;
      tag_pending_r <= 1'b0;
      ahead_r       <= '0;
      out_tag_r     <= 1'b0;
    end else begin
      if (tag_grant) begin
        tagged_r      <= 1'b1;
        tag_pending_r <= 1'b1;
        tag_id_r      <= grant_id;
        tag_entry_r   <= alloc;
        tag_upper_r   <= grant_upper;
        ahead_r       <= u_dut.count_r - COUNT_BITS'(retire && retire_last);
        tag_next_r    <= '0;
        tag_last_r    <= grant_last;
        tag_stream_r  <= u_dut.grant_index;
        tag_block_r   <= u_dut.grant_block;
        tag_beat_r    <= i_beat;
      end else begin
        if (tag_rlast) begin
          tag_pending_r <= 1'b0;
        end
        if (tag_retire) begin
          tag_next_r <= tag_next_r + 1'b1;
          if (tag_next_r == tag_last_r) begin
            tagged_r <= 1'b0;
          end
        end else if (tagged_r && retire && retire_last) begin
          ahead_r <= ahead_r - 1'b1;
        end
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
  // a texture or knot beat leaves the engine one cycle later.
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
  logic    pose_watch_r;
  logic    pose_err_r;
  logic    tex_ref_r;
  sample_t tex_expected_r;
  sample_t expected;

  assign tag_beat_fire = tag_pending_r && r_fire && rid == tag_id_r
                      && sent_r[tag_id_r] == tag_beat_r;
  assign expected = tag_err_r ? '0 : seen_data_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      seen_r       <= 1'b0;
      tag_err_r    <= 1'b0;
      out_watch_r  <= 1'b0;
      tex_watch_r  <= 1'b0;
      mesh_watch_r <= 1'b0;
      pose_watch_r <= 1'b0;
    end else begin
      if (tag_grant) begin
        seen_r    <= 1'b0;
        tag_err_r <= 1'b0;
      end else begin
        if (tag_beat_fire) begin
          seen_r <= 1'b1;
        end
        if (tag_pending_r && r_fire && rid == tag_id_r && i_rd_rresp != AXI_RESP_OKAY) begin
          tag_err_r <= 1'b1;
        end
      end
      out_watch_r <= tag_retire && tag_next_r == tag_beat_r;
      tex_watch_r <= out_watch_r && int'(tag_stream_r) < REF_STREAMS
                  && int'(tag_stream_r) % 3 != KIND_DEPTH;
      mesh_watch_r <= out_watch_r && int'(tag_stream_r) >= REF_STREAMS
                   && int'(tag_stream_r) < POSE_STREAM;
      pose_watch_r <= out_watch_r && int'(tag_stream_r) == POSE_STREAM;
    end
    if (tag_beat_fire) begin
      seen_data_r <= i_rd_rdata[CHECK_LSB+:SAMPLE_BITS];
    end
    out_seen_r     <= seen_r;
    out_expected_r <= expected;
    tex_ref_r      <= int'(tag_stream_r) >= 3;
    mesh_eye_r     <= tag_stream_r[0];
    tex_expected_r <= out_expected_r;
    pose_err_r     <= u_dut.out_err_r;
  end

  // ==========================================================================
  // ID and entry state of the engine
  // ==========================================================================
  // Used by the lemmas only, which make the properties inductive
  logic    [    IDS-1:0] ar_waiting;
  logic    [    IDS-1:0] in_flight;
  logic    [    IDS-1:0] id_ok;
  logic    [ORDERS-1:0] held;
  logic    [ORDERS-1:0] entry_ok;
  logic                  ptr_ok;
  logic                  retire_ok;
  logic                  tag_ok;
  logic                  arrived;
  logic    [ORDER_BITS+HALF_BITS-1:0] watch_addr;
  logic                  watch_written;
  sample_t               watch_stored;
  logic                  data_ok;
  logic                  err_ok;

  always_comb begin
    for (int e = 0; e < ORDERS; e++) begin
      held[e] = age_of(entry_t'(e), retire_entry) < u_dut.count_r;
    end
  end

  // A busy ID owns the lower entry of its burst and, past four beats, the
  // next one. It waits for its address handshake, has beats due, or has its
  // RLAST beat in the beat register.
  always_comb begin
    for (int s = 0; s < IDS; s++) begin
      entry_t lower;
      entry_t upper;
      beat_t  last;
      lower         = u_dut.id_lower_r[s];
      upper         = u_dut.id_upper_r[s];
      last          = burst_last_r[s];
      ar_waiting[s] = u_dut.arvalid_r && u_dut.arid_r == id_t'(s);
      in_flight[s]  = u_dut.beat_valid_r && u_dut.beat_id_r == id_t'(s);
      if (u_dut.id_free_r[s]) begin
        id_ok[s] = !issued_r[s] && !ar_waiting[s] && !in_flight[s] && u_dut.fill_beat_r[s] == '0;
      end else begin
        id_ok[s] = held[lower] && owner_r[lower] == id_t'(s) && !u_dut.done_r[lower]
                && upper == lower + 1'b1
                && u_dut.meta_last_r[lower] == lower_last(last) && !u_dut.meta_upper_r[lower]
                && (!last[BEAT_BITS-1] || (age_of(lower, retire_entry) + 1'b1 < u_dut.count_r
                    && owner_r[upper] == id_t'(s)
                    && !u_dut.done_r[upper] && u_dut.meta_last_r[upper] == last[HALF_BITS-1:0]
                    && u_dut.meta_upper_r[upper]));
        if (ar_waiting[s]) begin
          id_ok[s] = id_ok[s] && !issued_r[s] && !in_flight[s] && u_dut.fill_beat_r[s] == '0
                  && u_dut.arlast_r == last && !u_dut.id_err_r[s];
        end else if (issued_r[s]) begin
          id_ok[s] = id_ok[s] && length_r[s] == last && sent_r[s] <= last
                  && (in_flight[s] ? (!u_dut.beat_last_r && u_dut.fill_beat_r[s] < last
                                      && u_dut.fill_beat_r[s] + 1'b1 == sent_r[s])
                                   : u_dut.fill_beat_r[s] == sent_r[s]);
        end else begin
          id_ok[s] = id_ok[s] && in_flight[s] && u_dut.beat_last_r
                  && u_dut.fill_beat_r[s] == last;
        end
      end
    end
  end

  // An entry that is held and not done belongs to the busy ID that owns it.
  always_comb begin
    for (int e = 0; e < ORDERS; e++) begin
      id_t owner;
      owner = owner_r[e];
      if (!held[e]) begin
        entry_ok[e] = !u_dut.done_r[e];
      end else if (!u_dut.done_r[e]) begin
        entry_ok[e] = !u_dut.id_free_r[owner]
                   && (u_dut.id_lower_r[owner] == entry_t'(e)
                       || (burst_last_r[owner][BEAT_BITS-1]
                           && u_dut.id_upper_r[owner] == entry_t'(e)));
      end else begin
        entry_ok[e] = 1'b1;
      end
    end
  end

  assign ptr_ok = int'(u_dut.count_r) <= ORDERS
               && alloc == retire_entry + entry_t'(u_dut.count_r)
               && u_dut.retire_test_r == retire_entry
               && u_dut.room_r == {int'(u_dut.count_r) <= ORDERS - 2, int'(u_dut.count_r) < ORDERS}
               && (!u_dut.arvalid_r || !u_dut.id_free_r[u_dut.arid_r]);

  assign retire_ok = (retire_beat == '0 || u_dut.done_r[retire_entry])
                  && retire_beat <= u_dut.meta_last_r[retire_entry];

  // The tagged burst's current entry is the one its next beat leaves from.
  assign tag_ok = !tagged_r || (held[tag_current]
      && ahead_r == age_of(tag_current, retire_entry)
      && (ahead_r == '0 ? retire_beat == tag_next_r[HALF_BITS-1:0] : tag_next_r == '0)
      && tag_next_r <= tag_last_r && tag_beat_r <= tag_last_r
      && tag_upper_r == tag_last_r[BEAT_BITS-1]
      && owner_r[tag_current] == tag_id_r
      && u_dut.meta_stream_r[tag_current] == tag_stream_r
      && u_dut.meta_block_r[tag_current] == tag_block_r
      && u_dut.meta_upper_r[tag_current] == tag_next_r[BEAT_BITS-1]
      && u_dut.meta_last_r[tag_current] == (tag_next_r[BEAT_BITS-1] ? tag_last_r[HALF_BITS-1:0]
                                                                   : lower_last(tag_last_r))
      && (!tag_upper_r || tag_next_r[BEAT_BITS-1] || (ahead_r + 1'b1 < u_dut.count_r
          && owner_r[tag_upper_entry] == tag_id_r
          && u_dut.meta_stream_r[tag_upper_entry] == tag_stream_r
          && u_dut.meta_block_r[tag_upper_entry] == tag_block_r
          && u_dut.meta_upper_r[tag_upper_entry]
          && u_dut.meta_last_r[tag_upper_entry] == tag_last_r[HALF_BITS-1:0]
          && u_dut.done_r[tag_upper_entry] == u_dut.done_r[tag_entry_r]
          && (!u_dut.done_r[tag_entry_r]
              || u_dut.err_r[tag_upper_entry] == u_dut.err_r[tag_entry_r])))
      && (u_dut.done_r[tag_current] ? !tag_pending_r : (!u_dut.id_free_r[tag_id_r]
          && u_dut.id_lower_r[tag_id_r] == tag_entry_r && burst_last_r[tag_id_r] == tag_last_r
          && tag_next_r == '0
          && tag_pending_r == (ar_waiting[tag_id_r] || issued_r[tag_id_r]))));

  // Until it leaves, the watched beat is in the beat register, in the
  // reorder RAM or not yet returned.
  assign watch_addr = {tag_beat_r[BEAT_BITS-1] ? tag_upper_entry : tag_entry_r,
                       tag_beat_r[HALF_BITS-1:0]};
  assign watch_written = u_dut.beat_valid_r
                      && {u_dut.beat_entry, u_dut.beat_fill[HALF_BITS-1:0]} == watch_addr;
  assign watch_stored = watch_written ? u_dut.beat_data_r[CHECK_LSB+:SAMPLE_BITS]
                                      : u_dut.u_rob.g_flops.mem_r[watch_addr][
                                        CHECK_LSB+:SAMPLE_BITS];
  assign arrived = !tag_pending_r || (issued_r[tag_id_r] && sent_r[tag_id_r] > tag_beat_r);

  assign data_ok = !tagged_r || (ahead_r == '0 && tag_next_r > tag_beat_r)
                || (seen_r == arrived && (!seen_r || watch_stored == seen_data_r));

  assign err_ok = !tagged_r || (u_dut.done_r[tag_current] ? u_dut.err_r[tag_current] == tag_err_r
      : tag_err_r == (u_dut.id_err_r[tag_id_r] || (in_flight[tag_id_r] && u_dut.beat_err_r)));

  // ==========================================================================
  // Properties
  // ==========================================================================
  logic ok_id_free;
  logic ok_ar_free;
  logic ok_no_reuse;
  logic ok_retire_wait;
  logic ok_retire_order;
  logic ok_retire_arrived;
  logic ok_out_word;
  logic tag_lower_live;

  assign tag_lower_live = tagged_r && !tag_next_r[BEAT_BITS-1];

  assign ok_id_free = !grant || (u_dut.id_free_r[grant_id] && !issued_r[grant_id]
                                 && !ar_waiting[grant_id]);
  assign ok_ar_free = !ar_fire || !issued_r[arid];
  assign ok_no_reuse = !grant
      || ((!tag_lower_live || (alloc != tag_entry_r && (!grant_upper || alloc_next != tag_entry_r)))
          && (!tagged_r || !tag_upper_r
              || (alloc != tag_upper_entry && (!grant_upper || alloc_next != tag_upper_entry))));
  assign ok_retire_wait = !tagged_r || !retire || ahead_r == '0
                       || (retire_entry != tag_entry_r
                           && (!tag_upper_r || retire_entry != tag_upper_entry));
  assign ok_retire_order = !tag_retire || (retire_entry == tag_current
      && retire_beat == tag_next_r[HALF_BITS-1:0] && retire_last == tag_entry_end);
  assign ok_retire_arrived = !tag_retire || !tag_pending_r;
  assign ok_out_word = !out_tag_r || (u_dut.out_valid_r && u_dut.out_stream_r == tag_stream_r
                                      && u_dut.out_word_r == {tag_block_r, out_beat_r});

`ifdef FORMAL
  fdb_fv_start u_start (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n)
  );

  always_comb begin
    if (i_rd_rvalid) begin
      assume (rready && issued_r[rid] && int'(i_rd_rid) < IDS);
    end
  end

  // Checked in the current cycle, so that the lemmas of one cycle carry the
  // induction step
  always_comb begin
    if (i_rst_n) begin
      l_ids : assert (&id_ok);
      l_entries : assert (&entry_ok);
      l_pointers : assert (ptr_ok);
      l_retire : assert (retire_ok);
      l_tag : assert (tag_ok);
      l_data : assert (data_ok);
      l_err : assert (err_ok);
      l_watch : assert (!out_watch_r || (out_tag_r && out_seen_r));

      p_id_free : assert (ok_id_free);
      p_ar_free : assert (ok_ar_free);
      p_no_reuse : assert (ok_no_reuse);
      p_retire_wait : assert (ok_retire_wait);
      p_retire_order : assert (ok_retire_order);
      p_retire_arrived : assert (ok_retire_arrived);
      p_out_word : assert (ok_out_word);
      p_beat_data :
      assert (!out_watch_r || u_dut.out_samples[CHECK_LSB+:SAMPLE_BITS] == out_expected_r);
      p_tex_data :
      assert (!tex_watch_r || (tex_wvalid[tex_ref_r]
          && tex_wr[tex_ref_r].data[TWORD_BITS-1-:PIX_BITS] == PIX_BITS'(tex_expected_r)));
      p_mesh_data :
      assert (!mesh_watch_r || (mesh_valid[mesh_eye_r]
          && mesh_data[mesh_eye_r][CHECK_LSB+:SAMPLE_BITS] == tex_expected_r));
      p_pose_data :
      assert (!pose_watch_r || (pose_valid && pose_err == pose_err_r
          && pose_data[CHECK_LSB+:SAMPLE_BITS] == tex_expected_r));
    end
  end
`else
  l_ids :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) &id_ok)
  else $error("read engine: ID state differs from the slave's view");
  l_entries :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) &entry_ok)
  else $error("read engine: pending order entry without a busy ID");
  l_pointers :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ptr_ok)
  else $error("read engine: pointers differ from the entries held");
  l_retire :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) retire_ok)
  else $error("read engine: retire beat beyond its entry");
  l_tag :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) tag_ok)
  else $error("read engine: tagged burst differs from its entries");
  l_data :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) data_ok)
  else $error("read engine: watched beat differs from the slave's data in the buffer");
  l_err :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) err_ok)
  else $error("read engine: error flag of the tagged burst differs from its responses");
  l_watch :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) out_watch_r |-> out_tag_r && out_seen_r)
  else $error("read engine: watched beat left before it arrived");

  p_id_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    grant |-> u_dut.id_free_r[grant_id] && !issued_r[grant_id] && !ar_waiting[grant_id])
  else $error("read engine: ID granted before the RLAST of its burst");
  p_ar_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ar_fire |-> !issued_r[arid])
  else $error("read engine: second burst of one ID in flight");
  p_no_reuse :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ok_no_reuse)
  else $error("read engine: order entry reused before its last beat left");
  p_retire_wait :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ok_retire_wait)
  else $error("read engine: burst left before an earlier one");
  p_retire_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    tag_retire |-> retire_entry == tag_current && retire_beat == tag_next_r[HALF_BITS-1:0]
                   && retire_last == tag_entry_end)
  else $error("read engine: beat left out of order, twice or not at all");
  p_retire_arrived :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) tag_retire |-> !tag_pending_r)
  else $error("read engine: beat left before the RLAST of its burst");
  p_out_word :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    out_tag_r |-> u_dut.out_valid_r && u_dut.out_stream_r == tag_stream_r
                  && u_dut.out_word_r == {tag_block_r, out_beat_r})
  else $error("read engine: beat delivered with the wrong stream or word");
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
    tag_retire && tag_next_r == tag_beat_r && int'(tag_stream_r) >= REF_STREAMS
        && int'(tag_stream_r) < POSE_STREAM |=> ##1
        mesh_valid[$past(
      tag_stream_r[0], 2
  )] && mesh_data[$past(
      tag_stream_r[0], 2
  )][CHECK_LSB+:SAMPLE_BITS] == $past(
      expected, 2
  ))
  else $error("read engine: knot beat delivered with data other than its own");
  p_pose_data :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    tag_retire && tag_next_r == tag_beat_r && int'(tag_stream_r) == POSE_STREAM |=> ##1
        pose_valid && pose_err == $past(tag_err_r, 2)
        && pose_data[CHECK_LSB+:SAMPLE_BITS] == $past(
      expected, 2
  ))
  else $error("read engine: pose beat delivered with data or error flag other than its own");
`endif

endmodule
