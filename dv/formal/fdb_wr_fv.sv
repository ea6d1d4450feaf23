// ============================================================================
// fdb_wr_fv.sv : write engine bursts from buffer to response
// ============================================================================

module fdb_wr_fv
  import fdb_pkg::*;
  import fdb_back_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input logic i_wr_awready,
    input logic i_wr_wready,
    input logic i_wr_bvalid,
    input logic [1:0] i_wr_bresp,

    // Tag this burst if none is tagged
    input logic i_tag
);

  // Beats carry their eye and plane in their top two bits
  localparam int TAG_BITS = 2;
  localparam int TAG_LSB = AXI_DATA_BITS - TAG_BITS;
  localparam int OWED_BITS = 7;
  localparam int WQ_DEPTH = 8;
  localparam int BQ_DEPTH = 32;
  localparam int WOUT_DEPTH = 4;
  localparam int WQ_PTR_BITS = $clog2(WQ_DEPTH);
  localparam int BQ_PTR_BITS = $clog2(BQ_DEPTH);
  localparam int WOUT_PTR_BITS = $clog2(WOUT_DEPTH);

  typedef logic [BURST_LEN_BITS-1:0] beat_t;
  typedef logic [OWED_BITS-1:0] owed_t;
  typedef logic [TAG_BITS-1:0] tag_t;

  // ==========================================================================
  // Design under test
  // ==========================================================================
  logic                                   awvalid;
  logic [AXI_ADDR_BITS-1:0]               awaddr;
  logic [ AXI_LEN_BITS-1:0]               awlen;
  logic                                   wvalid;
  logic [AXI_DATA_BITS-1:0]               wdata;
  logic                                   wlast;
  logic                                   bready;
  logic [              1:0][        15:0] eye_rows;

  // Outputs that no property reads
  /* verilator lint_off UNUSEDSIGNAL */
  logic [              1:0]               ready;
  logic [   WR_ID_BITS-1:0]               awid;
  logic [              2:0]               awsize;
  logic [              1:0]               awburst;
  logic [AXI_STRB_BITS-1:0]               wstrb;
  logic [              1:0][SEQ_BITS-1:0] eye_seq;
  logic                                   frame_done;
  logic [     SEQ_BITS-1:0]               frame_done_seq;
  logic [     SEQ_BITS-1:0]               next_seq;
  logic                                   frame_done_bank;
  logic [              1:0]               bank_release;
  logic                                   wr_err;
  logic                                   wr_err_bank;
  /* verilator lint_on UNUSEDSIGNAL */

  fdb_wr u_dut (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_bank           ('0),
      .i_bank_complete  ('1),
      .i_valid          ('0),
      .o_ready          (ready),
      .i_pix            ('0),
      .o_wr_awvalid     (awvalid),
      .i_wr_awready     (i_wr_awready),
      .o_wr_awid        (awid),
      .o_wr_awaddr      (awaddr),
      .o_wr_awlen       (awlen),
      .o_wr_awsize      (awsize),
      .o_wr_awburst     (awburst),
      .o_wr_wvalid      (wvalid),
      .i_wr_wready      (i_wr_wready),
      .o_wr_wdata       (wdata),
      .o_wr_wstrb       (wstrb),
      .o_wr_wlast       (wlast),
      .i_wr_bvalid      (i_wr_bvalid),
      .o_wr_bready      (bready),
      .i_wr_bid         ('0),
      .i_wr_bresp       (i_wr_bresp),
      .o_eye_rows       (eye_rows),
      .o_eye_seq        (eye_seq),
      .o_frame_done     (frame_done),
      .o_frame_done_seq (frame_done_seq),
      .o_next_seq       (next_seq),
      .i_fwd_done       (1'b1),
      .o_frame_done_bank(frame_done_bank),
      .o_bank_release   (bank_release),
      .o_wr_err         (wr_err),
      .o_wr_err_bank    (wr_err_bank)
  );

  // ==========================================================================
  // Packer side
  // ==========================================================================
  // The proof script cuts the packers' bursts and beat data free. A burst
  // stays offered until it is taken, and a beat read for an eye and plane
  // returns data tagged with that eye and plane one cycle later.
  logic   [1:0]                    offered;
  burst_t [1:0]                    offer;
  logic   [1:0]                    taken;
  logic   [1:0][AXI_DATA_BITS-1:0] beat_data;
  logic   [1:0]                    beat_read;
  logic                            beat_plane;
  logic                            read_r;
  localparam int EYE_COPIES = AXI_DATA_BITS / 32;

  logic         read_eye_r;
  tag_t         read_tag_r;
  logic   [1:0] offered_r;
  burst_t [1:0] offer_r;
  logic         accept;
  logic         accept_eye;
  burst_t       accepted;

  assign offered    = u_dut.burst_valid;
  assign offer      = u_dut.burst;
  assign taken      = u_dut.burst_ready;
  assign beat_data  = u_dut.beat_data;
  assign beat_read  = u_dut.beat_ren;
  assign beat_plane = u_dut.beat_plane;
  assign accept     = |(offered & taken);
  assign accept_eye = offered[1] && taken[1];
  assign accepted   = offer[accept_eye];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      read_r    <= 1'b0;
      offered_r <= '0;
    end else begin
      read_r    <= |beat_read;
      offered_r <= offered & ~taken;
    end
    read_eye_r <= beat_read[1];
    read_tag_r <= {beat_read[1], beat_plane};
    offer_r    <= offer;
  end

  // ==========================================================================
  // Slave and tagged burst
  // ==========================================================================
  // Bursts accepted from the packers and not yet seen on each channel. A
  // response is given only for a burst whose address and last beat have
  // both been seen.
  logic          aw_fire;
  logic          w_fire;
  logic          b_fire;
  owed_t         aw_owed_r;
  owed_t         w_owed_r;
  owed_t         b_owed_r;
  logic          tagged_r;
  burst_t        tag_r;
  logic          tag_eye_r;
  owed_t         aw_ahead_r;
  owed_t         w_ahead_r;
  owed_t         b_ahead_r;
  logic          tag_aw_r;
  logic          tag_w_r;
  beat_t         tag_beat_r;
  logic          tag_aw;
  logic          tag_w;
  logic          tag_b;
  tag_t          tag_kind;
  logic          tag_last;
  logic          b_row_r;
  logic          b_eye_r;
  beat_t         w_sent_r;
  logic   [15:0] b_rows_r;

  assign aw_fire = awvalid && i_wr_awready;
  assign w_fire = wvalid && i_wr_wready;
  assign b_fire = i_wr_bvalid && bready;
  assign tag_aw = tagged_r && !tag_aw_r && aw_ahead_r == '0 && aw_fire;
  assign tag_w = tagged_r && !tag_w_r && w_ahead_r == '0 && w_fire;
  assign tag_b = tagged_r && b_ahead_r == '0 && b_fire;
  assign tag_kind = {tag_eye_r, tag_r.chroma};
  assign tag_last = tag_beat_r == tag_r.len;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      aw_owed_r <= '0;
      w_owed_r  <= '0;
      b_owed_r  <= '0;
      tagged_r  <= 1'b0;
      b_row_r   <= 1'b0;
      w_sent_r  <= '0;
    end else begin
      if (w_fire) begin
        w_sent_r <= wlast ? '0 : w_sent_r + 1'b1;
      end

      aw_owed_r <= aw_owed_r + OWED_BITS'(accept) - OWED_BITS'(aw_fire);
      w_owed_r  <= w_owed_r + OWED_BITS'(accept) - OWED_BITS'(w_fire && wlast);
      b_owed_r  <= b_owed_r + OWED_BITS'(accept) - OWED_BITS'(b_fire);

      if (!tagged_r && accept && i_tag) begin
        tagged_r   <= 1'b1;
        tag_r      <= accepted;
        tag_eye_r  <= accept_eye;
        aw_ahead_r <= aw_owed_r - OWED_BITS'(aw_fire);
        w_ahead_r  <= w_owed_r - OWED_BITS'(w_fire && wlast);
        b_ahead_r  <= b_owed_r - OWED_BITS'(b_fire);
        tag_aw_r   <= 1'b0;
        tag_w_r    <= 1'b0;
        tag_beat_r <= '0;
      end else if (tagged_r) begin
        if (tag_aw) begin
          tag_aw_r <= 1'b1;
        end else if (aw_fire && !tag_aw_r) begin
          aw_ahead_r <= aw_ahead_r - 1'b1;
        end
        if (tag_w) begin
          tag_beat_r <= tag_beat_r + 1'b1;
          tag_w_r    <= wlast;
        end else if (w_fire && wlast && !tag_w_r) begin
          w_ahead_r <= w_ahead_r - 1'b1;
        end
        if (tag_b) begin
          tagged_r <= 1'b0;
        end else if (b_fire) begin
          b_ahead_r <= b_ahead_r - 1'b1;
        end
      end

      b_row_r <= tag_b && tag_r.row_end;
    end
    b_eye_r  <= tag_eye_r;
    b_rows_r <= tag_r.row + 1'b1;
  end

  // ==========================================================================
  // Bursts and beats inside the engine
  // ==========================================================================
  // Used by the lemmas only, which make the properties inductive. Beats in
  // flight are the output FIFO entries, oldest first, then the beat in the
  // read stage. The beats of the tagged burst among them are those that
  // follow exactly w_ahead_r last beats.
  localparam int FLIGHT = WOUT_DEPTH + 1;

  wbeat_t                   tag_entry;
  wbeat_t [   WQ_DEPTH-1:0] wq_entry;
  logic   [AXI_DATA_BITS:0] wout_entry;
  bresp_t                   bq_tag_entry;
  logic   [     FLIGHT-1:0] flight_valid;
  logic   [     FLIGHT-1:0] flight_last;
  tag_t   [     FLIGHT-1:0] flight_tag;
  int                       lasts;
  int                       trailing;
  int                       tag_beats;
  int                       tag_index;
  logic                     flight_ok;
  logic                     tag_w_ok;

  always_comb begin
    tag_entry = '{eye: tag_eye_r, chroma: tag_r.chroma, len: tag_r.len};
    for (int i = 0; i < WQ_DEPTH; i++) begin
      wq_entry[i] = u_dut.u_wq.mem_r[WQ_PTR_BITS'(u_dut.u_wq.rd_ptr_r+WQ_PTR_BITS'(i))];
    end
    bq_tag_entry = u_dut.u_bq.mem_r[BQ_PTR_BITS'(u_dut.u_bq.rd_ptr_r+BQ_PTR_BITS'(b_ahead_r))];

    for (int i = 0; i < FLIGHT; i++) begin
      if (i < WOUT_DEPTH) begin
        flight_valid[i] = i < int'(u_dut.u_wout.level_r);
        wout_entry = u_dut.u_wout.mem_r[WOUT_PTR_BITS'(u_dut.u_wout.rd_ptr_r+WOUT_PTR_BITS'(i))];
        flight_last[i] = wout_entry[AXI_DATA_BITS];
        flight_tag[i] = wout_entry[TAG_LSB+:TAG_BITS];
      end else begin
        flight_valid[i] = u_dut.read_r;
        flight_last[i]  = u_dut.read_last_r;
        flight_tag[i]   = read_tag_r;
      end
    end

    lasts     = 0;
    trailing  = 0;
    tag_beats = 0;
    flight_ok = 1'b1;
    for (int i = 0; i < FLIGHT; i++) begin
      if (flight_valid[i]) begin
        if (tagged_r && !tag_w_r && lasts == int'(w_ahead_r)) begin
          if (flight_tag[i] != tag_kind
              || flight_last[i] != (int'(tag_beat_r) + tag_beats == int'(tag_r.len))) begin
            flight_ok = 1'b0;
          end
          tag_beats = tag_beats + 1;
        end
        lasts    = lasts + int'(flight_last[i]);
        trailing = flight_last[i] ? 0 : trailing + 1;
      end
    end

    // The tagged burst is in flight up to its last beat, or waits in the
    // burst queue with its first beats in flight.
    tag_index = int'(w_ahead_r) - lasts;
    if (!tagged_r || tag_w_r) begin
      tag_w_ok = 1'b1;
    end else if (tag_index < 0) begin
      tag_w_ok = int'(tag_beat_r) + tag_beats == int'(tag_r.len) + 1;
    end else if (tag_index < int'(u_dut.u_wq.level_r)) begin
      tag_w_ok = wq_entry[tag_index] == tag_entry
      && (tag_index == 0 ? int'(u_dut.wbeat_r) == int'(tag_beat_r) + tag_beats :
          tag_beats == 0 && tag_beat_r == '0);
    end else begin
      tag_w_ok = 1'b0;
    end
  end

  logic engine_ok;
  logic fifo_ok;
  logic tag_b_ok;
  logic tag_aw_ok;

  // Each queue's write pointer leads its read pointer by its level
  assign fifo_ok =
      u_dut.u_wq.wr_ptr_r == WQ_PTR_BITS'(u_dut.u_wq.rd_ptr_r + u_dut.u_wq.level_r)
      && u_dut.u_bq.wr_ptr_r == BQ_PTR_BITS'(u_dut.u_bq.rd_ptr_r + u_dut.u_bq.level_r)
      && u_dut.u_wout.wr_ptr_r == WOUT_PTR_BITS'(u_dut.u_wout.rd_ptr_r + u_dut.u_wout.level_r);

  assign engine_ok = read_r == u_dut.read_r && (!read_r || u_dut.read_eye_r == {EYE_COPIES{read_eye_r}})
                  && aw_owed_r == owed_t'(awvalid)
                  && int'(w_owed_r) == int'(u_dut.u_wq.level_r) + lasts
                  && b_owed_r == owed_t'(u_dut.u_bq.level_r)
                  && int'(u_dut.u_wq.level_r) <= WQ_DEPTH
                  && int'(u_dut.u_bq.level_r) <= BQ_DEPTH
                  && int'(u_dut.u_wout.level_r) + int'(u_dut.read_r) <= WOUT_DEPTH
                  && int'(u_dut.wbeat_r) == trailing + (lasts == 0 ? int'(w_sent_r) : 0)
                  && (u_dut.u_wq.level_r == '0 ? u_dut.wbeat_r == '0
                                                : u_dut.wbeat_r <= wq_entry[0].len)
                  && aw_owed_r <= b_owed_r && w_owed_r <= b_owed_r
                  && fifo_ok;

  assign tag_b_ok = !tagged_r || (b_ahead_r < b_owed_r && (tag_w_r || w_ahead_r <= b_ahead_r)
      && bq_tag_entry.eye == tag_eye_r && bq_tag_entry.row == tag_r.row
      && bq_tag_entry.row_end == tag_r.row_end);

  assign tag_aw_ok = !tagged_r || ((tag_aw_r || (aw_ahead_r == '0 && awaddr == tag_r.addr
                       && awlen == AXI_LEN_BITS'(tag_r.len) && aw_owed_r == b_owed_r - b_ahead_r))
      && (tag_w_r || w_owed_r == w_ahead_r + b_owed_r - b_ahead_r)
      && (!tag_aw_r || aw_owed_r <= b_owed_r - b_ahead_r - 1'b1)
      && (!tag_w_r || w_owed_r <= b_owed_r - b_ahead_r - 1'b1));

  // ==========================================================================
  // Properties
  // ==========================================================================
`ifdef FORMAL
  fdb_fv_start u_start (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n)
  );

  always_comb begin
    if (i_rst_n) begin
      for (int eye = 0; eye < 2; eye++) begin
        if (offered_r[eye]) begin
          assume (offered[eye] && offer[eye] == offer_r[eye]);
        end
      end
      if (read_r) begin
        assume (beat_data[read_eye_r][TAG_LSB+:TAG_BITS] == read_tag_r);
      end
      if (i_wr_bvalid) begin
        assume (aw_owed_r < b_owed_r && w_owed_r < b_owed_r);
      end
    end
  end

  always_comb begin
    if (i_rst_n) begin
      l_engine : assert (engine_ok);
      l_tag_b : assert (tag_b_ok);
      l_tag_aw : assert (tag_aw_ok);
      l_tag_w : assert (tag_w_ok);
      l_flight : assert (flight_ok);

      p_aw_owed : assert (!aw_fire || aw_owed_r != '0);
      p_w_owed : assert (!w_fire || w_owed_r != '0);
      p_aw : assert (!tag_aw || (awaddr == tag_r.addr && awlen == AXI_LEN_BITS'(tag_r.len)));
      p_w : assert (!tag_w || (wdata[TAG_LSB+:TAG_BITS] == tag_kind && wlast == tag_last));
      p_b : assert (!tag_b || (tag_aw_r && tag_w_r));
      p_rows : assert (!b_row_r || eye_rows[b_eye_r] == b_rows_r);
    end
  end
`else
  l_engine :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) engine_ok)
  else $error("write engine: queues differ from the bursts owed");
  l_tag_b :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) tag_b_ok)
  else $error("write engine: tagged burst differs from its response queue entry");
  l_tag_aw :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) tag_aw_ok)
  else $error("write engine: tagged burst differs from the address channel");
  l_tag_w :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) tag_w_ok)
  else $error("write engine: tagged burst differs from its data queue entry");
  l_flight :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) flight_ok)
  else $error("write engine: tagged burst beats in flight out of order");

  p_aw_owed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) aw_fire |-> aw_owed_r != '0)
  else $error("write engine: address sent for no burst");
  p_w_owed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) w_fire |-> w_owed_r != '0)
  else $error("write engine: data beat sent for no burst");
  p_aw :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    tag_aw |-> awaddr == tag_r.addr && awlen == AXI_LEN_BITS'(tag_r.len))
  else $error("write engine: tagged burst lost, repeated or changed on the address channel");
  p_w :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    tag_w |-> wdata[TAG_LSB+:TAG_BITS] == tag_kind && wlast == tag_last)
  else $error("write engine: tagged burst has a wrong, missing or extra beat");
  p_b :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) tag_b |-> tag_aw_r && tag_w_r)
  else $error("write engine: response taken for a burst not yet sent");
  p_rows :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    tag_b && tag_r.row_end |=> eye_rows[$past(
      tag_eye_r
  )] == $past(
      tag_r.row
  ) + 1'b1)
  else $error("write engine: row end response did not count its row");
`endif

endmodule
