// ============================================================================
// fdb_fwd_fv.sv : z-test checks against a shadow maximum key
// ============================================================================

module fdb_fwd_fv
  import fdb_pkg::*;
#(
    parameter int COUNT_BITS = 3
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_hold,

    // Watched band word and its contents, taken in reset
    input logic [DBAND_SLOT_BITS+WORD_IDX_BITS-1:0] i_watch_addr,
    input logic [                   EWORD_BITS-1:0] i_fill,

    // Read data of cycles that return no watched word
    input logic [EWORD_BITS-1:0] i_noise,

    // Time this flush if none is timed
    input logic i_watch_flush,

    output logic o_flushed
);

  localparam int LANE_BITS = $clog2(WORD_PIX);
  localparam int ADDR_BITS = DBAND_SLOT_BITS + WORD_IDX_BITS;

  // Cycles from the issue of a flush to its count in o_done_rows
  localparam int FLUSH_LATENCY = 2;

  // Request kinds of the z-test stage
  localparam logic [1:0] KIND_PIX = 2'd1;
  localparam logic [1:0] KIND_FLUSH = 2'd2;

  typedef logic [ADDR_BITS-1:0] addr_t;
  typedef logic [EWORD_BITS-1:0] data_t;

  // Lanes are compared by key, and a key names exactly one entry
  function automatic key_t lane_of(input data_t data, input int lane);
    return depth_key(data[lane*ENTRY_BITS+:ENTRY_BITS]);
  endfunction

  // ==========================================================================
  // Design under test
  // ==========================================================================
  bank_t [                1:0] bank;
  logic                        band_ren;
  logic  [DBAND_SLOT_BITS-1:0] band_rslot;
  logic  [  WORD_IDX_BITS-1:0] band_rword;
  data_t                       band_rdata;
  logic                        band_wen;
  logic  [DBAND_SLOT_BITS-1:0] band_wslot;
  logic  [  WORD_IDX_BITS-1:0] band_wword;
  data_t                       band_wdata;
  logic                        band_wnext;

  // Flushes are counted in the low bits of the done count
  /* verilator lint_off UNUSEDSIGNAL */
  logic  [       ROW_BITS-1:0] done_rows;
  logic  [  WORD_IDX_BITS-1:0] band_wnext_word;
  /* verilator lint_on UNUSEDSIGNAL */

  always_comb begin
    for (int b = 0; b < 2; b++) begin
      bank[b] = bank_t'(0);
    end
  end

  // Ports outside the z-test are left open
  /* verilator lint_off PINCONNECTEMPTY */
  fdb_fwd #(
      .INDEX(0)
  ) u_dut (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_bank           (bank),
      .i_strip          ('0),
      .i_dep_valid      (1'b0),
      .o_dep_ready      (),
      .i_dep_data       ('0),
      .o_band_drop      (),
      .o_band_drop_bank (),
      .i_band_init_done (1'b1),
      .i_clr_rows       ('0),
      .o_band_ren       (band_ren),
      .o_band_rslot     (band_rslot),
      .o_band_rword     (band_rword),
      .i_band_rdata     (band_rdata),
      .o_band_wen       (band_wen),
      .o_band_wslot     (band_wslot),
      .o_band_wword     (band_wword),
      .o_band_wdata     (band_wdata),
      .o_band_wnext     (band_wnext),
      .o_band_wnext_word(band_wnext_word),
      .i_band_hold      (i_hold),
      .o_done_rows      (done_rows),
      .o_busy           ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // ==========================================================================
  // Request stream
  // ==========================================================================
  // The proof cuts u_dut.op_b free and the testbench forces it, so every
  // request sequence reaches the z-test.
  logic  [          1:0] op_kind;
  addr_t                 op_addr;
  logic  [LANE_BITS-1:0] op_lane;
  entry_t                op_entry;
  logic                  pix_take;
  logic                  flush_take;

  assign op_kind    = u_dut.op_b.kind;
  assign op_addr    = {u_dut.op_b.slot, u_dut.op_b.word};
  assign op_lane    = u_dut.op_b.lane;
  assign op_entry   = u_dut.op_b.entry;
  assign pix_take   = i_rst_n && !i_hold && op_kind == KIND_PIX;
  assign flush_take = i_rst_n && !i_hold && op_kind == KIND_FLUSH;

  // ==========================================================================
  // Watched word of the band
  // ==========================================================================
  // Only the watched word is stored. Every other read returns noise, as does
  // a read that meets a write of its own word, so the result holds for any
  // contents of the other words and either read-during-write behaviour.
  addr_t watch_addr_r;
  addr_t raddr;
  addr_t waddr;
  logic  watch_read;
  logic  watch_write;
  data_t band_r;
  logic  rd_valid_r;
  data_t rd_data_r;

  assign raddr       = {band_rslot, band_rword};
  assign waddr       = {band_wslot, band_wword};
  assign watch_read  = band_ren && raddr == watch_addr_r;
  assign watch_write = band_wen && waddr == watch_addr_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      watch_addr_r <= i_watch_addr;
      band_r       <= i_fill;
      rd_valid_r   <= 1'b0;
    end else begin
      if (watch_write) begin
        band_r <= band_wdata;
      end
      rd_valid_r <= watch_read && !watch_write;
    end
    rd_data_r <= band_r;
  end

  assign band_rdata = rd_valid_r ? rd_data_r : i_noise;

  // ==========================================================================
  // Shadow maximum and ownership
  // ==========================================================================
  // The watched word is owned from its band read until its write-back. A
  // write and a read of it in one cycle hand it over.
  data_t                shadow_r;
  logic  [WORD_PIX-1:0] touched_r;
  logic                 owned_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      shadow_r  <= i_fill;
      touched_r <= '0;
    end else if (pix_take && op_addr == watch_addr_r) begin
      for (int l = 0; l < WORD_PIX; l++) begin
        if (op_lane == LANE_BITS'(l)) begin
          if (depth_key(op_entry) > lane_of(shadow_r, l)) begin
            shadow_r[l*ENTRY_BITS+:ENTRY_BITS] <= op_entry;
          end
          touched_r[l] <= 1'b1;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      owned_r <= 1'b0;
    end else if (watch_read) begin
      owned_r <= 1'b1;
    end else if (watch_write) begin
      owned_r <= 1'b0;
    end
  end

  // ==========================================================================
  // Flush accounting
  // ==========================================================================
  logic [COUNT_BITS-1:0] flush_in_r;
  logic [COUNT_BITS-1:0] in_flight;
  logic                  pix_since_r;
  logic                  timed_r;
  logic                  timed_issued_r;
  logic [           1:0] timed_age_r;
  logic [COUNT_BITS-1:0] timed_target_r;
  logic                  timed_pending;

  assign in_flight     = flush_in_r - done_rows[COUNT_BITS-1:0];
  assign timed_pending = timed_r && done_rows[COUNT_BITS-1:0] != timed_target_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      flush_in_r     <= '0;
      pix_since_r    <= 1'b0;
      timed_r        <= 1'b0;
      timed_issued_r <= 1'b0;
      timed_age_r    <= '0;
      timed_target_r <= '0;
    end else begin
      if (flush_take) begin
        flush_in_r  <= flush_in_r + 1'b1;
        pix_since_r <= 1'b0;
      end else if (pix_take) begin
        pix_since_r <= 1'b1;
      end

      if (!timed_pending && flush_take && i_watch_flush) begin
        timed_r        <= 1'b1;
        timed_issued_r <= 1'b0;
        timed_age_r    <= '0;
        timed_target_r <= flush_in_r + 1'b1;
      end else if (!timed_pending) begin
        timed_r <= 1'b0;
      end else if (!timed_issued_r) begin
        timed_issued_r <= !i_hold;
        timed_age_r    <= 2'(!i_hold);
      end else if (timed_age_r != '1) begin
        timed_age_r <= timed_age_r + 1'b1;
      end
    end
  end

  // Comparing low bits is exact while fewer than 2^COUNT_BITS flushes are in flight.
  assign o_flushed = i_rst_n && in_flight == '0 && !pix_since_r;

  // ==========================================================================
  // Lane checks
  // ==========================================================================
  logic at_most;
  logic write_keeps;
  logic write_in_place;

  always_comb begin
    at_most        = 1'b1;
    write_keeps    = 1'b1;
    write_in_place = 1'b1;
    for (int l = 0; l < WORD_PIX; l++) begin
      if (lane_of(band_r, l) > lane_of(shadow_r, l)) begin
        at_most = 1'b0;
      end
      if (lane_of(band_wdata, l) < lane_of(band_r, l)) begin
        write_keeps = 1'b0;
      end
      if (!touched_r[l] && lane_of(band_wdata, l) != lane_of(band_r, l)) begin
        write_in_place = 1'b0;
      end
    end
  end

  // ==========================================================================
  // Pipeline state of the z-test
  // ==========================================================================
  // These relate the z-test registers to the shadow. They are proved with
  // the rest and make the checks inductive.
  logic  op_pix;
  logic  op_flush;
  logic  m_pix;
  logic  m_flush;
  addr_t op_r_addr;
  addr_t m_addr;
  addr_t wb_addr;
  addr_t ev_addr;
  logic  wb_watch;
  logic  m_read_watch;
  logic  ev_watch;
  data_t current;
  data_t expect_max;
  logic  wb_above_band;
  logic  untouched_kept;

  assign op_pix       = u_dut.op_r.kind == KIND_PIX;
  assign op_flush     = u_dut.op_r.kind == KIND_FLUSH;
  assign m_pix        = u_dut.m_r.kind == KIND_PIX;
  assign m_flush      = u_dut.m_r.kind == KIND_FLUSH;
  assign op_r_addr    = {u_dut.op_r.slot, u_dut.op_r.word};
  assign m_addr       = {u_dut.m_r.slot, u_dut.m_r.word};
  assign wb_addr      = {u_dut.wb_slot_r, u_dut.wb_word_r};
  assign ev_addr      = {u_dut.ev_slot_r, u_dut.ev_word_r};
  assign wb_watch     = u_dut.wb_valid_r && wb_addr == watch_addr_r;
  assign m_read_watch = m_pix && !u_dut.m_hit_r && m_addr == watch_addr_r;
  assign ev_watch     = u_dut.ev_valid_r && ev_addr == watch_addr_r;
  assign current      = wb_watch ? u_dut.wb_data_r : band_r;

  always_comb begin
    expect_max     = current;
    wb_above_band  = 1'b1;
    untouched_kept = 1'b1;
    for (int l = 0; l < WORD_PIX; l++) begin
      if (m_pix && m_addr == watch_addr_r && u_dut.m_r.lane == LANE_BITS'(l)
          && depth_key(u_dut.m_r.entry) > lane_of(
              expect_max, l
          )) begin
        expect_max[l*ENTRY_BITS+:ENTRY_BITS] = u_dut.m_r.entry;
      end
      if (op_pix && op_r_addr == watch_addr_r && u_dut.op_r.lane == LANE_BITS'(l)
          && depth_key(u_dut.op_r.entry) > lane_of(
              expect_max, l
          )) begin
        expect_max[l*ENTRY_BITS+:ENTRY_BITS] = u_dut.op_r.entry;
      end
      if (lane_of(u_dut.wb_data_r, l) < lane_of(band_r, l)) begin
        wb_above_band = 1'b0;
      end
      if (!touched_r[l] && (lane_of(
              current, l
          ) != lane_of(
              band_r, l
          ) || lane_of(
              shadow_r, l
          ) != lane_of(
              band_r, l
          ))) begin
        untouched_kept = 1'b0;
      end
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

  always_comb begin
    assume (op_kind != 2'd3);
  end

  l_kinds :
  assert property (@(posedge i_clk)
    !i_rst_n || (u_dut.op_r.kind != 2'd3 && u_dut.m_r.kind != 2'd3));
  l_hit :
  assert property (@(posedge i_clk)
    !i_rst_n || !m_pix || u_dut.m_hit_r == (u_dut.wb_valid_r && wb_addr == m_addr));
  l_read_data :
  assert property (@(posedge i_clk)
    !i_rst_n || !m_read_watch || ev_watch || (rd_valid_r && rd_data_r == band_r));
  l_last_write :
  assert property (@(posedge i_clk) !i_rst_n || !ev_watch || u_dut.ev_data_r == band_r);
  l_wb_above_band :
  assert property (@(posedge i_clk) !i_rst_n || !wb_watch || wb_above_band);
  l_owner :
  assert property (@(posedge i_clk) !i_rst_n || owned_r == (wb_watch || m_read_watch));
  l_shadow :
  assert property (@(posedge i_clk) !i_rst_n || shadow_r == expect_max);
  l_untouched :
  assert property (@(posedge i_clk) !i_rst_n || untouched_kept);
  l_touched :
  assert property (@(posedge i_clk)
    !i_rst_n || ((!op_pix || op_r_addr != watch_addr_r || touched_r[u_dut.op_r.lane])
                 && (!m_pix || m_addr != watch_addr_r || touched_r[u_dut.m_r.lane])));
  l_in_flight :
  assert property (@(posedge i_clk)
    !i_rst_n || in_flight == COUNT_BITS'(op_flush) + COUNT_BITS'(m_flush));
  l_pix_since :
  assert property (@(posedge i_clk)
    !i_rst_n || pix_since_r || (!op_pix && (!m_pix || op_flush)
                                && (!u_dut.wb_valid_r || in_flight != '0)));
  l_timed_waiting :
  assert property (@(posedge i_clk)
    !i_rst_n || !timed_pending || timed_issued_r
    || (op_flush && timed_target_r == flush_in_r));
  l_timed_issued :
  assert property (@(posedge i_clk)
    !i_rst_n || !timed_pending || !timed_issued_r
    || (m_flush && timed_age_r == 2'd1
        && timed_target_r == done_rows[COUNT_BITS-1:0] + 1'b1));

  p_flushed_max :
  assert property (@(posedge i_clk) !o_flushed || band_r == shadow_r);
  p_flushed_free :
  assert property (@(posedge i_clk) !o_flushed || !owned_r);
  p_flushed_quiet :
  assert property (@(posedge i_clk) !o_flushed || (!band_ren && !band_wen && !band_wnext));
  p_never_above :
  assert property (@(posedge i_clk) !i_rst_n || at_most);
  p_write_keeps :
  assert property (@(posedge i_clk) !i_rst_n || !watch_write || write_keeps);
  p_write_in_place :
  assert property (@(posedge i_clk) !i_rst_n || !watch_write || write_in_place);
  p_write_owned :
  assert property (@(posedge i_clk) !i_rst_n || !watch_write || owned_r);
  p_read_exclusive :
  assert property (@(posedge i_clk) !i_rst_n || !watch_read || !owned_r || watch_write);
  p_flush_count :
  assert property (@(posedge i_clk) !i_rst_n || int'(in_flight) <= 2);
  p_flush_progress :
  assert property (@(posedge i_clk)
    !i_rst_n || !timed_pending || !timed_issued_r || int'(timed_age_r) < FLUSH_LATENCY);
`else
  l_kinds :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    u_dut.op_r.kind != 2'd3 && u_dut.m_r.kind != 2'd3)
  else $error("ztest: request of no known kind");
  l_hit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    m_pix |-> u_dut.m_hit_r == (u_dut.wb_valid_r && wb_addr == m_addr))
  else $error("ztest: merge hit flag differs from the write-back register");
  l_read_data :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    m_read_watch |-> ev_watch || (rd_valid_r && rd_data_r == band_r))
  else $error("ztest: merge of a word without fresh read data");
  l_last_write :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ev_watch |-> u_dut.ev_data_r == band_r)
  else $error("ztest: kept write-back differs from the band");
  l_wb_above_band :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) wb_watch |-> wb_above_band)
  else $error("ztest: write-back register below the band");
  l_owner :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) owned_r == (wb_watch || m_read_watch))
  else $error("ztest: owner of a word differs from the pipeline");
  l_shadow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) shadow_r == expect_max)
  else $error("ztest: shadow differs from the newest word and pending requests");
  l_untouched :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) untouched_kept)
  else $error("ztest: lane that no pixel addressed has changed");
  l_touched :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (op_pix && op_r_addr == watch_addr_r |-> touched_r[u_dut.op_r.lane])
    and (m_pix && m_addr == watch_addr_r |-> touched_r[u_dut.m_r.lane]))
  else $error("ztest: pending request on a lane not marked");
  l_in_flight :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    in_flight == COUNT_BITS'(op_flush) + COUNT_BITS'(m_flush))
  else $error("ztest: flushes in flight differ from the pipeline");
  l_pix_since :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !pix_since_r |-> !op_pix && (!m_pix || op_flush) && (!u_dut.wb_valid_r || in_flight != '0))
  else $error("ztest: pixel in flight behind a flush");
  l_timed_waiting :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    timed_pending && !timed_issued_r |-> op_flush && timed_target_r == flush_in_r)
  else $error("ztest: timed flush left the request register unissued");
  l_timed_issued :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    timed_pending && timed_issued_r |-> m_flush && timed_age_r == 2'd1
    && timed_target_r == done_rows[COUNT_BITS-1:0] + 1'b1)
  else $error("ztest: timed flush not in the merge stage after its issue");

  p_flushed_max :
  assert property (@(posedge i_clk) o_flushed |-> band_r == shadow_r)
  else $error("ztest: band word differs from the shadow maximum key after a flush");
  p_flushed_free :
  assert property (@(posedge i_clk) o_flushed |-> !owned_r)
  else $error("ztest: band word still owned after a flush");
  p_flushed_quiet :
  assert property (@(posedge i_clk) o_flushed |-> !band_ren && !band_wen && !band_wnext)
  else $error("ztest: band access after a flush with no new pixel");
  p_never_above :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) at_most)
  else $error("ztest: band lane above every key written to it");
  p_write_keeps :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) watch_write |-> write_keeps)
  else $error("ztest: write-back lowers a band lane");
  p_write_in_place :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) watch_write |-> write_in_place)
  else $error("ztest: write-back changes a lane that no pixel addressed");
  p_write_owned :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) watch_write |-> owned_r)
  else $error("ztest: write-back of a word that was not read");
  p_read_exclusive :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) watch_read && owned_r |-> watch_write)
  else $error("ztest: second copy of a word read from the band");
  p_flush_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) int'(in_flight) <= 2)
  else $error("ztest: flush counted twice or lost");
  p_flush_progress :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    timed_pending && timed_issued_r |-> int'(timed_age_r) < FLUSH_LATENCY)
  else $error("ztest: flush not counted in time");
`endif

endmodule
