// ============================================================================
// fdb_zring.sv : filtered depth ring of one eye and reference
// ============================================================================

module fdb_zring
  import fdb_pkg::*;
#(
    parameter int INDEX = 0
) (
    input logic i_clk,
    input logic i_rst_n,

    // Filtered codes from the post-filter, in pinhole row order
    input  logic  i_wr_valid,
    output logic  o_wr_ready,
    input  code_t i_wr_code,
    input  logic  i_wr_tag,
    input  logic  i_wr_last,

    // Row counts against the reverse warper
    output logic [ROW_BITS-1:0] o_rows,
    output logic [DIM_BITS-1:0] o_cols,
    input  logic [ROW_BITS-1:0] i_release,

    // Code reads of the reverse warper
    input  logic                   i_rd_en,
    input  logic  [ZSLOT_BITS-1:0] i_rd_slot,
    input  logic  [    X_BITS-1:0] i_rd_x,
    output code_t                  o_rd_code,
    output logic                   o_rd_tag,
    output logic                   o_busy
);

  localparam int LANE_BITS = $clog2(WORD_PIX);
  localparam int RING_WORDS = ZROWS * WORDS_PER_ROW;
  localparam int RING_ADDR_BITS = ZSLOT_BITS + WORD_IDX_BITS;

  typedef logic [ZSLOT_BITS-1:0] slot_t;
  typedef logic [WORD_IDX_BITS-1:0] word_t;
  typedef logic [LANE_BITS-1:0] lane_t;
  typedef logic [ROW_BITS-1:0] row_t;
  typedef logic [EWORD_BITS-1:0] dword_t;

  function automatic slot_t next_slot(input slot_t slot);
    return (int'(slot) == ZROWS - 1) ? '0 : slot + 1'b1;
  endfunction

  // ==========================================================================
  // Write position
  // ==========================================================================
  logic wr_fire;
  logic row_done;
  lane_t lane_r;
  word_t word_r;
  slot_t wr_slot_r;
  row_t wr_row_r;
  row_t wr_row_inc_r;
  dword_t pack_r;
  logic wen_r;
  logic wlast_r;
  logic [RING_ADDR_BITS-1:0] waddr_r;

  assign wr_fire  = i_wr_valid && o_wr_ready;
  assign row_done = wr_fire && i_wr_last;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      lane_r    <= '0;
      word_r    <= '0;
      wr_slot_r <= '0;
      wr_row_r  <= '0;
      wen_r     <= 1'b0;
      wlast_r   <= 1'b0;
    end else begin
      wen_r   <= wr_fire && lane_r == '1;
      wlast_r <= row_done;
      if (wr_fire) begin
        lane_r <= lane_r + 1'b1;
        if (lane_r == '1) begin
          word_r <= word_r + 1'b1;
        end
        if (i_wr_last) begin
          word_r    <= '0;
          wr_slot_r <= next_slot(wr_slot_r);
          wr_row_r  <= wr_row_inc_r;
        end
      end
    end
  end

  // Row counts advance at most once a word, so the next one is formed a
  // cycle ahead.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wr_row_inc_r <= row_t'(1);
    end else begin
      wr_row_inc_r <= wr_row_r + 1'b1;
    end
  end

  // Codes shift in from the top, so the sixteenth code of a word lands the
  // first one in lane 0.
  always_ff @(posedge i_clk) begin
    if (wr_fire) begin
      pack_r <= {i_wr_code, i_wr_tag, pack_r[EWORD_BITS-1:ENTRY_BITS]};
    end
    if (wr_fire && lane_r == '1) begin
      waddr_r <= {wr_slot_r, word_r};
    end
  end

  // ==========================================================================
  // Room for the row being written
  // ==========================================================================
  // Row r reuses the slot of row r - ZROWS, so it may be written once
  // r < release + ZROWS. A release may run ahead of the rows written, when
  // the reader needs no more rows of a frame, so the distance is signed.
  // Both tests are formed from registers and the release only grows, so a
  // stale value only delays the writer. Right after a row ends, the test
  // made for the row after it stands in for one cycle.
  row_t release_r;
  row_t ahead;
  logic room_r;
  logic room_next_r;
  logic moved_r;

  assign ahead = wr_row_r - release_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      release_r   <= '0;
      room_r      <= 1'b0;
      room_next_r <= 1'b0;
      moved_r     <= 1'b0;
    end else begin
      release_r   <= i_release;
      room_r      <= ahead[ROW_BITS-1] || ahead < row_t'(ZROWS);
      room_next_r <= ahead[ROW_BITS-1] || ahead < row_t'(ZROWS - 1);
      moved_r     <= row_done;
    end
  end

  assign o_wr_ready = moved_r ? room_next_r : room_r;

  // ==========================================================================
  // Ring storage
  // ==========================================================================
  // A row counts once its last word is in the RAM, so a read issued after
  // the count moves sees the whole row. The columns of the row being written
  // count the same way, word by word.
  row_t   rows_r;
  row_t   rows_inc_r;
  logic   [DIM_BITS-1:0] cols_r;
  lane_t  rd_lane_r;
  entry_t rd_entry_r;
  dword_t rdata;

  fdb_ram_1r1w #(
      .WIDTH(EWORD_BITS),
      .DEPTH(RING_WORDS)
  ) u_ring (
      .i_clk  (i_clk),
      .i_wen  (i_rst_n && wen_r),
      .i_waddr(waddr_r),
      .i_wdata(pack_r),
      .i_ren  (i_rst_n && i_rd_en),
      .i_raddr({i_rd_slot, i_rd_x[X_BITS-1:LANE_BITS]}),
      .o_rdata(rdata)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rows_r     <= '0;
      rows_inc_r <= row_t'(1);
      cols_r     <= '0;
    end else begin
      rows_inc_r <= rows_r + 1'b1;
      if (wen_r && wlast_r) begin
        rows_r <= rows_inc_r;
        cols_r <= '0;
      end else if (wen_r) begin
        cols_r <= cols_r + DIM_BITS'(WORD_PIX);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    rd_lane_r <= i_rd_x[LANE_BITS-1:0];
    rd_entry_r <= rdata[rd_lane_r*ENTRY_BITS+:ENTRY_BITS];
  end

  assign o_rows    = rows_r;
  assign o_cols    = cols_r;
  assign o_rd_code = rd_entry_r.code;
  assign o_rd_tag  = rd_entry_r.tag;

  // ==========================================================================
  // Status
  // ==========================================================================
  row_t held;
  logic busy_r;

  assign held = rows_r - release_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      busy_r <= 1'b0;
    end else begin
      busy_r <= (!held[ROW_BITS-1] && held != '0) || wr_row_r != rows_r || lane_r != '0
             || word_r != '0 || wen_r;
    end
  end

  assign o_busy = busy_r;

  // ==========================================================================
  // Assertions
  // ==========================================================================
`ifndef SYNTHESIS
  row_t  write_ahead;
  row_t  release_step;
  slot_t rows_slot_r;
  int    read_back;
  row_t  read_held;

  assign write_ahead = wr_row_r - i_release;
  assign release_step = i_release - release_r;
  assign read_held = rows_r - i_release;
  assign read_back     = (int'(rows_slot_r) > int'(i_rd_slot)) ? int'(rows_slot_r) - int'(i_rd_slot)
                                                                : int'(rows_slot_r) + ZROWS - int'(i_rd_slot);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rows_slot_r <= '0;
    end else if (wen_r && wlast_r) begin
      rows_slot_r <= next_slot(rows_slot_r);
    end
  end

  a_slot_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    wr_fire |-> write_ahead[ROW_BITS-1] || write_ahead < row_t'(ZROWS))
  else
    $error("zring %0d: row %0d written over a held row, release %0d", INDEX, wr_row_r, i_release);
  a_release_forward :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $past(
      i_rst_n
  ) |-> !release_step[ROW_BITS-1])
  else $error("zring %0d: release went back from %0d to %0d", INDEX, release_r, i_release);
  // A read is of a complete held row, or of a written column of the row in
  // progress while the ring still has room for it.
  logic read_partial;

  assign read_partial = !read_held[ROW_BITS-1] && (read_held < row_t'(ZROWS))
                        && (i_rd_slot == rows_slot_r) && (DIM_BITS'(i_rd_x) < cols_r);

  a_read_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_rd_en |-> (!read_held[ROW_BITS-1] && read_back <= int'(read_held)) || read_partial)
  else $error("zring %0d: read of slot %0d, which holds no complete held row or written column", INDEX, i_rd_slot);
  a_last_on_word :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) row_done |-> lane_r == '1)
  else $error("zring %0d: row ends inside a word", INDEX);
  a_row_width :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (wr_fire && lane_r == '1 && !i_wr_last) |-> word_r != '1)
  else $error("zring %0d: row longer than MAX_WIDTH", INDEX);
  a_ready_in_reset :
  assert property (@(posedge i_clk) !i_rst_n |=> !o_wr_ready)
  else $error("zring %0d: ready during reset", INDEX);
  a_rows_spaced :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (wen_r && wlast_r) |=> !(wen_r && wlast_r))
  else $error("zring %0d: rows counted in consecutive cycles", INDEX);
  a_rows_written_spaced :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) row_done |=> !row_done)
  else $error("zring %0d: rows ended in consecutive cycles", INDEX);
  a_rows_behind :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (wr_row_r - rows_r) <= row_t'(1))
  else $error("zring %0d: more than one row waiting for its last word", INDEX);

  // The writer stays within ZROWS rows past the release, and the release
  // leads it by at most two frames.
  a_ahead_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (int'($signed(ahead)) <= ZROWS) && (int'($signed(ahead)) >= -2 * MAX_HEIGHT))
  else $error("zring %0d: row %0d too far from release %0d", INDEX, wr_row_r, release_r);
  a_held_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (int'($signed(held)) <= ZROWS) && (int'($signed(held)) >= -2 * MAX_HEIGHT))
  else $error("zring %0d: rows %0d too far from release %0d", INDEX, rows_r, release_r);
`endif

endmodule
