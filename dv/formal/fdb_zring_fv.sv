// ============================================================================
// fdb_zring_fv.sv : filtered depth ring against the warper's held rows
// ============================================================================

module fdb_zring_fv
  import fdb_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input logic  i_wr_valid,
    input code_t i_wr_code,
    input logic  i_wr_tag,
    input logic  i_wr_last,

    input logic [ROW_BITS-1:0] i_release,

    input logic                  i_rd_en,
    input logic [ZSLOT_BITS-1:0] i_rd_slot,
    input logic [    X_BITS-1:0] i_rd_x,

    // Watched ring slot, row and column, taken in reset
    input logic [ZSLOT_BITS-1:0] i_slot,
    input logic [  ROW_BITS-1:0] i_row,
    input logic [    X_BITS-1:0] i_column
);

  localparam int LANE_BITS = $clog2(WORD_PIX);

  typedef logic [ZSLOT_BITS-1:0] slot_t;
  typedef logic [WORD_IDX_BITS-1:0] word_t;
  typedef logic [LANE_BITS-1:0] lane_t;
  typedef logic [ROW_BITS-1:0] row_t;
  typedef logic [X_BITS-1:0] column_t;

  function automatic slot_t slot_step(input slot_t slot);
    return (int'(slot) == ZROWS - 1) ? '0 : slot + 1'b1;
  endfunction

  // Ring distance from slot from up to slot to
  function automatic row_t slot_back(input slot_t to, input slot_t from);
    return (to >= from) ? row_t'(to - from) : row_t'(int'(to) + ZROWS - int'(from));
  endfunction

  // ==========================================================================
  // Design under test
  // ==========================================================================
  logic                 wr_ready;
  logic  [ROW_BITS-1:0] rows;
  logic  [DIM_BITS-1:0] cols;
  code_t                rd_code;
  logic                 rd_tag;
  logic                 busy;

  fdb_zring u_dut (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_wr_valid(i_wr_valid),
      .o_wr_ready(wr_ready),
      .i_wr_code (i_wr_code),
      .i_wr_tag  (i_wr_tag),
      .i_wr_last (i_wr_last),
      .o_rows    (rows),
      .o_cols    (cols),
      .i_release (i_release),
      .i_rd_en   (i_rd_en),
      .i_rd_slot (i_rd_slot),
      .i_rd_x    (i_rd_x),
      .o_rd_code (rd_code),
      .o_rd_tag  (rd_tag),
      .o_busy    (busy)
  );

  entry_t rd_entry;

  assign rd_entry = '{code: rd_code, tag: rd_tag};

  // ==========================================================================
  // Writer model
  // ==========================================================================
  // Running row, slot, word and lane of the next code, and the row, slot
  // and word of the word that completes in this cycle.
  logic  fire;
  logic  word_end;
  row_t  row_r;
  slot_t slot_r;
  word_t word_r;
  lane_t lane_r;
  logic  wpend_r;
  row_t  wrow_r;
  slot_t wslot_r;
  word_t wword_r;

  assign fire     = i_wr_valid && wr_ready;
  assign word_end = fire && lane_r == '1;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      row_r   <= '0;
      slot_r  <= '0;
      word_r  <= '0;
      lane_r  <= '0;
      wpend_r <= 1'b0;
    end else begin
      wpend_r <= word_end;
      if (fire) begin
        lane_r <= lane_r + 1'b1;
      end
      if (word_end) begin
        word_r <= word_r + 1'b1;
      end
      if (fire && i_wr_last) begin
        row_r  <= row_r + 1'b1;
        slot_r <= slot_step(slot_r);
        word_r <= '0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (word_end) begin
      wrow_r  <= row_r;
      wslot_r <= slot_r;
      wword_r <= word_r;
    end
  end

  // ==========================================================================
  // Watched slot
  // ==========================================================================
  // The row last stored in the watched slot, taken from the RAM write
  // address, and the ring's last written row and slot.
  logic  ram_write;
  slot_t ram_slot;
  slot_t watch_r;
  logic  stored_r;
  row_t  stored_row_r;
  logic  last_r;
  row_t  last_row_r;
  slot_t last_slot_r;
  logic  watch_write;

  assign ram_write   = u_dut.u_ring.i_wen;
  assign ram_slot    = slot_t'(u_dut.u_ring.i_waddr >> WORD_IDX_BITS);
  assign watch_write = ram_write && ram_slot == watch_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      watch_r  <= (int'(i_slot) < ZROWS) ? i_slot : '0;
      stored_r <= 1'b0;
      last_r   <= 1'b0;
    end else begin
      if (watch_write) begin
        stored_r     <= 1'b1;
        stored_row_r <= wrow_r;
      end
      if (ram_write) begin
        last_r      <= 1'b1;
        last_row_r  <= wrow_r;
        last_slot_r <= wslot_r;
      end
    end
  end

  // ==========================================================================
  // Reader's release
  // ==========================================================================
  row_t release_r;
  row_t release_step;
  row_t release_far;
  row_t overwrite_age;

  assign release_step  = i_release - release_r;
  assign release_far   = i_release - row_r;
  assign overwrite_age = stored_row_r - i_release;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      release_r <= '0;
    end else begin
      release_r <= i_release;
    end
  end

  // ==========================================================================
  // Watched code
  // ==========================================================================
  // The code and tag accepted for the watched row and column, and the slot that the
  // row took. The code stays live until the row lies below the release, since
  // a released row is never held again. Running rows are 32 bits wide, so
  // the row number itself comes back after 2^32 rows.
  row_t    code_row_r;
  column_t column_r;
  word_t   column_word;
  lane_t   column_lane;
  logic    code_known_r;
  logic    code_live_r;
  slot_t   code_slot_r;
  entry_t  code_r;
  logic    code_accept;
  row_t    code_above;

  assign column_word = column_r[X_BITS-1:LANE_BITS];
  assign column_lane = column_r[LANE_BITS-1:0];
  assign code_accept = fire && row_r == code_row_r && word_r == column_word && lane_r == column_lane;
  assign code_above = code_row_r - i_release;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      code_row_r   <= i_row;
      column_r     <= i_column;
      code_known_r <= 1'b0;
      code_live_r  <= 1'b0;
    end else begin
      code_live_r <= (code_accept || code_live_r) && !code_above[ROW_BITS-1];
      if (code_accept) begin
        code_known_r <= 1'b1;
        code_slot_r  <= slot_r;
        code_r       <= '{code: i_wr_code, tag: i_wr_tag};
      end
    end
  end

  // Reads that the reverse warper may issue for the watched code: the row is
  // at or above the release, and either complete in the ring or in progress
  // with the column below the columns written.
  row_t code_behind;
  logic code_readable;
  logic read_watched;

  assign code_behind = rows - code_row_r;
  assign code_readable = code_live_r && !code_above[ROW_BITS-1]
                         && ((!code_behind[ROW_BITS-1] && code_behind != '0)
                             || (code_behind == '0 && DIM_BITS'(column_r) < cols));
  assign read_watched = i_rst_n && i_rd_en && i_rd_slot == code_slot_r && i_rd_x == column_r
                        && code_readable;

  // Used by the lemmas only
  row_t  ahead;
  logic  room_held;
  row_t  next_row;
  slot_t next_slot;

  assign next_row = wpend_r ? wrow_r : row_r;
  assign next_slot = wpend_r ? wslot_r : slot_r;

  assign ahead = u_dut.wr_row_r - u_dut.release_r;
  assign room_held = (u_dut.moved_r ? u_dut.room_next_r : u_dut.room_r)
                     -> (ahead[ROW_BITS-1] || ahead < row_t'(ZROWS));

  // ==========================================================================
  // Properties
  // ==========================================================================
`ifdef FORMAL
  logic first_r = 1'b1;
  logic after_reset_r = 1'b0;

  always_ff @(posedge i_clk) begin
    first_r       <= 1'b0;
    after_reset_r <= !i_rst_n;
  end

  fdb_fv_start u_start (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n)
  );

  // Post-filter: rows end on a word and are at most MAX_WIDTH long
  always_comb begin
    if (i_rst_n && i_wr_valid && i_wr_last) begin
      assume (lane_r == '1);
    end
    if (i_rst_n && i_wr_valid && lane_r == '1 && !i_wr_last) begin
      assume (word_r != '1);
    end
  end

  // Reverse warper: the release starts at 0, never goes back and leads the
  // rows written by at most two frames
  always_comb begin
    if (i_rst_n && after_reset_r) begin
      assume (i_release == '0);
    end
    if (i_rst_n && !first_r && !after_reset_r) begin
      assume (!release_step[ROW_BITS-1]);
    end
    if (i_rst_n) begin
      assume ((int'($signed(release_far)) >= -ZROWS)
              && (int'($signed(release_far)) <= 2 * MAX_HEIGHT));
    end
  end

  l_writer :
  assert property (@(posedge i_clk)
    !i_rst_n || (u_dut.wr_row_r == row_r && u_dut.wr_slot_r == slot_r
                 && u_dut.word_r == word_r && u_dut.lane_r == lane_r && int'(slot_r) < ZROWS));
  l_pending :
  assert property (@(posedge i_clk)
    !i_rst_n || (u_dut.wen_r == wpend_r && (!wpend_r || u_dut.waddr_r == {wslot_r, wword_r})));
  l_pending_row :
  assert property (@(posedge i_clk)
    !i_rst_n || !wpend_r || (wrow_r == row_r && wslot_r == slot_r)
    || (wrow_r + 1'b1 == row_r && slot_step(
      wslot_r
  ) == slot_r && u_dut.wlast_r));
  l_release :
  assert property (@(posedge i_clk) !i_rst_n || (u_dut.release_r == release_r && room_held));
  l_pending_room :
  assert property (@(posedge i_clk) !i_rst_n || !wpend_r || $signed(wrow_r - release_r) < ZROWS);
  l_last :
  assert property (@(posedge i_clk)
    !i_rst_n || !last_r || (int'(last_slot_r) < ZROWS
                            && ((last_row_r == next_row && last_slot_r == next_slot)
                                || (last_row_r + 1'b1 == next_row && slot_step(
      last_slot_r
  ) == next_slot))));
  l_stored :
  assert property (@(posedge i_clk)
    !i_rst_n || (int'(watch_r) < ZROWS && (!stored_r
                 || (last_r && last_row_r - stored_row_r == slot_back(
      last_slot_r, watch_r
  )))));

  p_word_slot :
  assert property (@(posedge i_clk) !i_rst_n || !ram_write || u_dut.u_ring.i_waddr == {wslot_r, wword_r});
  p_held_kept :
  assert property (@(posedge i_clk)
    !i_rst_n || !watch_write || !stored_r || stored_row_r == wrow_r || overwrite_age[ROW_BITS-1]);

  // Watched code in the packer, in the pending word or in the RAM
  logic  code_packing;
  logic  code_pending;
  row_t  code_ahead;
  lane_t pack_lane;
  entry_t ring_code;
  logic   read1_r;
  logic   read2_r;
  entry_t expect1_r;
  entry_t expect2_r;

  assign code_packing = row_r == code_row_r && word_r == column_word && lane_r != '0
                        && column_lane < lane_r;
  assign code_pending = wpend_r && wrow_r == code_row_r && wword_r == column_word;
  assign code_ahead = row_r - code_row_r;
  assign pack_lane = column_lane - lane_r;
  assign ring_code = u_dut.u_ring.g_flops.mem_r[{
    code_slot_r, column_word
  }][column_lane*ENTRY_BITS+:ENTRY_BITS];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      read1_r <= 1'b0;
      read2_r <= 1'b0;
    end else begin
      read1_r <= read_watched;
      read2_r <= read1_r;
    end
    expect1_r <= code_r;
    expect2_r <= expect1_r;
  end

  l_last_lane :
  assert property (@(posedge i_clk) !i_rst_n || !u_dut.wlast_r || lane_r == '0);
  l_row_next :
  assert property (@(posedge i_clk)
    !i_rst_n || u_dut.wr_row_inc_r == u_dut.wr_row_r + 1'b1
    || (u_dut.wlast_r && u_dut.wr_row_inc_r == u_dut.wr_row_r));
  l_rows_next :
  assert property (@(posedge i_clk)
    !i_rst_n || u_dut.rows_inc_r == u_dut.rows_r + 1'b1
    || (!u_dut.wlast_r && u_dut.rows_inc_r == u_dut.rows_r));
  l_count :
  assert property (@(posedge i_clk)
    !i_rst_n || (wpend_r ? (rows == wrow_r && cols == DIM_BITS'({wword_r, lane_t'(0)})
                            && u_dut.wlast_r == (wrow_r != row_r))
                         : (rows == row_r && cols == DIM_BITS'({word_r, lane_t'(0)})
                            && !u_dut.wlast_r)));
  l_code_packing :
  assert property (@(posedge i_clk)
    !i_rst_n || !code_packing || (code_known_r && entry_t'(u_dut.pack_r[pack_lane*ENTRY_BITS+:ENTRY_BITS]) == code_r));
  l_code_pending :
  assert property (@(posedge i_clk)
    !i_rst_n || !code_pending || (code_known_r && entry_t'(u_dut.pack_r[column_lane*ENTRY_BITS+:ENTRY_BITS]) == code_r));
  l_code_slot :
  assert property (@(posedge i_clk)
    !i_rst_n || !code_live_r || (code_known_r && int'(code_slot_r) < ZROWS && !code_ahead[ROW_BITS-1]
                               && code_ahead <= row_t'(ZROWS) && slot_back(
      slot_r, code_slot_r
  ) == ((code_ahead == row_t'(ZROWS)) ? '0 : code_ahead)));
  l_code_stored :
  assert property (@(posedge i_clk)
    !i_rst_n || !code_live_r || code_packing || code_pending
    || ring_code == code_r);
  l_read :
  assert property (@(posedge i_clk)
    !i_rst_n || !read1_r || (u_dut.rd_lane_r == column_lane
                             && entry_t'(u_dut.rdata[column_lane*ENTRY_BITS+:ENTRY_BITS]) == expect1_r));

  p_read_code :
  assert property (@(posedge i_clk) !i_rst_n || !read2_r || rd_entry == expect2_r);
`else
  a_last_on_word :
  assume property (@(posedge i_clk) disable iff (!i_rst_n) i_wr_valid && i_wr_last |-> lane_r == '1);
  a_row_width :
  assume property (@(posedge i_clk) disable iff (!i_rst_n)
    i_wr_valid && lane_r == '1 && !i_wr_last |-> word_r != '1);
  a_release_forward :
  assume property (@(posedge i_clk) disable iff (!i_rst_n) $past(i_rst_n) |-> !release_step[ROW_BITS-1]);

  p_word_slot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    ram_write |-> u_dut.u_ring.i_waddr == {wslot_r, wword_r})
  else
    $error(
        "zring: word of row %0d written at slot %0d, expected %0d",
        $sampled(
            wrow_r
        ),
        $sampled(
            ram_slot
        ),
        $sampled(
            wslot_r
        )
    );
  p_held_kept :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    watch_write && stored_r && stored_row_r != wrow_r |-> overwrite_age[ROW_BITS-1])
  else
    $error(
        "zring: row %0d overwritten by row %0d, release %0d",
        $sampled(
            stored_row_r
        ),
        $sampled(
            wrow_r
        ),
        $sampled(
            i_release
        )
    );
  p_read_code :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    read_watched |-> ##ZRING_LAT rd_entry == $past(
      code_r, ZRING_LAT
  ))
  else
    $error(
        "zring: row %0d column %0d read %0h, written %0h",
        code_row_r,
        column_r,
        $sampled(
            rd_entry
        ),
        $past(
            code_r, ZRING_LAT
        )
    );
`endif

endmodule
