// ============================================================================
// fdb_median.sv : band reader and 3x3 median post-filter
// ============================================================================

module fdb_median
  import fdb_pkg::*;
#(
    parameter int INDEX = 0
) (
    input logic        i_clk,
    input logic        i_rst_n,
    input bank_t [1:0] i_bank,

    // Forward warper progress and ring release
    input  logic [ROW_BITS-1:0] i_done_rows,
    output logic [ROW_BITS-1:0] o_clr_rows,

    // Depth band read and clear
    output logic                       o_pf_req,
    output logic [DBAND_SLOT_BITS-1:0] o_pf_slot,
    output logic [  WORD_IDX_BITS-1:0] o_pf_word,
    input  logic                       i_pf_gnt,
    input  logic                       i_pf_rvalid,
    input  logic [     EWORD_BITS-1:0] i_pf_rdata,

    // Filtered codes in eye row order
    output logic  o_med_valid,
    input  logic  i_med_ready,
    output code_t o_med_code,
    output logic  o_med_tag,
    output logic  o_med_last,
    output logic  o_busy,

    // Frames whose last row has been read from the band
    output logic [SEQ_BITS-1:0] o_frames
);

  localparam int LANE_BITS = $clog2(WORD_PIX);
  localparam int WQ_DEPTH = 4;
  localparam int TQ_DEPTH = 2;
  localparam int OQ_DEPTH = 8;
  localparam int WQ_BITS = $clog2(WQ_DEPTH + 1);
  localparam int TQ_BITS = $clog2(TQ_DEPTH + 1);
  localparam int OQ_BITS = $clog2(OQ_DEPTH + 1);

  typedef logic [DBAND_SLOT_BITS-1:0] slot_t;
  typedef logic [WORD_IDX_BITS-1:0] word_t;
  typedef logic [EWORD_BITS-1:0] dword_t;

  // Pass j of a frame reads band row j and emits the filtered row j - 1.
  typedef enum logic [1:0] {
    PASS_FIRST  = 2'd0,
    PASS_SECOND = 2'd1,
    PASS_MIDDLE = 2'd2
  } pass_e;

  typedef struct packed {
    pass_e pass;
    logic  odd;
    logic  frame_last;
    logic  word_last;
    word_t word;
  } wmeta_t;

  // ==========================================================================
  // Band reader
  // ==========================================================================
  logic   [SEQ_BITS-1:0] frame_r;
  logic                  active_r;
  logic   [DIM_BITS-1:0] width_r;
  logic   [DIM_BITS-1:0] height_r;
  logic   [ROW_BITS-1:0] base_r;
  logic   [ROW_BITS-1:0] base_next_r;
  logic   [DIM_BITS-1:0] row_r;
  word_t                 word_r;
  slot_t                 slot_r;
  logic   [ROW_BITS-1:0] clr_rows_r;
  logic   [         1:0] clr_pulse_r;
  logic   [ WQ_BITS-1:0] wq_used_r;
  logic                  frame_start;
  logic   [ROW_BITS-1:0] final_src;
  logic   [ROW_BITS-1:0] final_margin;
  logic   [ROW_BITS-1:0] done_rows_r;
  logic   [ROW_BITS-1:0] final_src_r;
  logic   [ROW_BITS-1:0] final_need_r;
  logic   [         1:0] row_moved_r;
  logic                  row_final;
  logic                  row_final_r;
  logic                  word_last;
  logic                  req;
  logic                  wq_pop;
  wmeta_t                req_meta;
  wmeta_t                gnt_meta_r;

  assign frame_start  = !active_r && i_bank[frame_r[0]].valid
                     && i_bank[frame_r[0]].job.seq == frame_r;

  // Row j is final once source row min(H-1, j+BAND) is warped. The done
  // count and the running row it must pass are registered ahead of the test,
  // which is safe because the count only grows. The test is registered too,
  // and it is cleared for three cycles whenever the row or the frame changes,
  // while the needed row catches up.
  assign final_src    = ROW_BITS'((row_r + DIM_BITS'(BAND) >= height_r) ? height_r - 1'b1
                                                                       : row_r + DIM_BITS'(BAND));
  assign final_margin = done_rows_r - final_need_r;
  assign row_final = !final_margin[ROW_BITS-1] && final_margin != '0;
  assign word_last = (word_r == word_t'((width_r >> LANE_BITS) - 1'b1));
  assign req = active_r && row_final_r && (int'(wq_used_r) < WQ_DEPTH);

  always_comb begin
    req_meta.pass       = (row_r == '0) ? PASS_FIRST
                        : (row_r == DIM_BITS'(1)) ? PASS_SECOND : PASS_MIDDLE;
    req_meta.odd = row_r[0];
    req_meta.frame_last = (row_r == height_r - 1'b1);
    req_meta.word_last = word_last;
    req_meta.word = word_r;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      frame_r      <= '0;
      active_r     <= 1'b0;
      width_r      <= '0;
      height_r     <= '0;
      base_r       <= '0;
      row_r        <= '0;
      word_r       <= '0;
      slot_r       <= '0;
      clr_rows_r   <= '0;
      clr_pulse_r  <= '0;
      wq_used_r    <= '0;
      row_final_r  <= 1'b0;
      done_rows_r  <= '0;
      final_src_r  <= '0;
      final_need_r <= '0;
      row_moved_r  <= '0;
    end else begin
      row_final_r  <= row_final && !frame_start && !(i_pf_gnt && word_last) && (row_moved_r == '0);
      done_rows_r  <= i_done_rows;
      final_src_r  <= final_src;
      final_need_r <= base_r + final_src_r;
      row_moved_r  <= {row_moved_r[0], frame_start || (i_pf_gnt && word_last)};

      if (frame_start) begin
        active_r <= 1'b1;
        width_r  <= i_bank[frame_r[0]].job.width;
        height_r <= i_bank[frame_r[0]].job.height;
        row_r    <= '0;
        word_r   <= '0;
      end

      if (i_pf_gnt) begin
        word_r <= word_last ? '0 : word_r + 1'b1;
        if (word_last) begin
          row_r  <= row_r + 1'b1;
          slot_r <= (int'(slot_r) == DBAND_ROWS - 1) ? '0 : slot_r + 1'b1;
          if (row_r == height_r - 1'b1) begin
            active_r <= 1'b0;
            frame_r  <= frame_r + 1'b1;
            base_r   <= base_next_r;
          end
        end
      end

      // The slot is released two cycles after its last grant, once the clear
      // write of the last word has been done.
      clr_pulse_r <= {clr_pulse_r[0], i_pf_gnt && word_last};
      if (clr_pulse_r[1]) begin
        clr_rows_r <= clr_rows_r + 1'b1;
      end

      wq_used_r <= wq_used_r + WQ_BITS'(i_pf_gnt) - WQ_BITS'(wq_pop);
    end
  end

  // The next frame's base is formed ahead, so the add stays off the grant
  // path. It is stale only in the cycle after a frame start or end.
  always_ff @(posedge i_clk) begin
    gnt_meta_r  <= req_meta;
    base_next_r <= base_r + ROW_BITS'(height_r);
  end

  assign o_pf_req   = req;
  assign o_pf_slot  = slot_r;
  assign o_pf_word  = word_r;
  assign o_clr_rows = clr_rows_r;

  // ==========================================================================
  // Word queue
  // ==========================================================================
  logic wq_valid;
  logic wq_ready;
  wmeta_t wq_meta;
  dword_t wq_data;
  /* verilator lint_off UNUSEDSIGNAL */
  logic [$clog2(WQ_DEPTH+1)-1:0] wq_level;  // credits track the queue instead
  /* verilator lint_on UNUSEDSIGNAL */

  fdb_fifo #(
      .WIDTH($bits(wmeta_t) + EWORD_BITS),
      .DEPTH(WQ_DEPTH)
  ) u_wq (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(i_pf_rvalid),
      .o_ready(wq_ready),
      .i_data ({gnt_meta_r, i_pf_rdata}),
      .o_valid(wq_valid),
      .i_ready(wq_pop),
      .o_data ({wq_meta, wq_data}),
      .o_level(wq_level)
  );

  // ==========================================================================
  // Line buffers
  // ==========================================================================
  // Row j goes to buffer j mod 2. Heights are even, so the last row of a
  // frame always sits in buffer 1 and the row above it in buffer 0.
  logic                 final_pass_r;
  word_t                final_word_r;
  word_t                final_last_r;
  logic   [TQ_BITS-1:0] tq_used_r;
  logic                 tq_room;
  logic                 step_queue;
  logic                 step_final;
  logic                 step_emit;
  word_t                lb_addr;
  logic   [        1:0] lb_wen;
  dword_t               lb_rdata       [2];
  logic                 t_valid_r;
  logic                 t_first_word_r;
  logic                 t_last_word_r;
  dword_t               t_new_r;
  logic                 tq_pop;

  // The row selects of the triple are kept in one copy per 16 data bits, to
  // bound their fan-out into the word multiplexers.
  localparam int SEL_COPIES = (EWORD_BITS + 15) / 16;

  (* keep *)logic [SEL_COPIES-1:0] t_top_is_center_r;
  (* keep *)logic [SEL_COPIES-1:0] t_bottom_is_center_r;
  (* keep *)logic [SEL_COPIES-1:0] t_odd_r;

  assign tq_room    = int'(tq_used_r) < TQ_DEPTH;
  assign step_queue = !final_pass_r && wq_valid && (wq_meta.pass == PASS_FIRST || tq_room);
  assign step_final = final_pass_r && tq_room;
  assign step_emit  = step_final || (step_queue && wq_meta.pass != PASS_FIRST);
  assign wq_pop     = step_queue;
  assign lb_addr    = final_pass_r ? final_word_r : wq_meta.word;
  assign lb_wen[0]  = i_rst_n && step_queue && !wq_meta.odd;
  assign lb_wen[1]  = i_rst_n && step_queue && wq_meta.odd;

  for (genvar k = 0; k < 2; k++) begin : g_line
    fdb_ram_1r1w #(
        .WIDTH(EWORD_BITS),
        .DEPTH(WORDS_PER_ROW)
    ) u_line (
        .i_clk  (i_clk),
        .i_wen  (lb_wen[k]),
        .i_waddr(wq_meta.word),
        .i_wdata(wq_data),
        .i_ren  (i_rst_n && (step_queue || step_final)),
        .i_raddr(lb_addr),
        .o_rdata(lb_rdata[k])
    );
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      final_pass_r <= 1'b0;
      final_word_r <= '0;
      final_last_r <= '0;
      t_valid_r    <= 1'b0;
    end else begin
      if (step_queue && wq_meta.frame_last && wq_meta.word_last) begin
        final_pass_r <= 1'b1;
        final_word_r <= '0;
        final_last_r <= wq_meta.word;
      end else if (step_final) begin
        final_word_r <= final_word_r + 1'b1;
        if (final_word_r == final_last_r) begin
          final_pass_r <= 1'b0;
        end
      end
      t_valid_r <= step_emit;
    end
  end

  always_ff @(posedge i_clk) begin
    t_first_word_r       <= (lb_addr == '0);
    t_last_word_r        <= final_pass_r ? (final_word_r == final_last_r) : wq_meta.word_last;
    t_top_is_center_r    <= {SEL_COPIES{!final_pass_r && wq_meta.pass == PASS_SECOND}};
    t_bottom_is_center_r <= {SEL_COPIES{final_pass_r}};
    t_odd_r              <= {SEL_COPIES{!final_pass_r && wq_meta.odd}};
    t_new_r              <= wq_data;
  end

  // ==========================================================================
  // Triple queue
  // ==========================================================================
  typedef struct packed {
    logic   first_word;
    logic   last_word;
    dword_t top;
    dword_t center;
    dword_t bottom;
  } triple_t;

  triple_t t_in;
  triple_t tq_out;
  logic    tq_valid;
  logic    tq_ready;
  /* verilator lint_off UNUSEDSIGNAL */
  logic [$clog2(TQ_DEPTH+1)-1:0] tq_level;  // credits track the queue instead
  /* verilator lint_on UNUSEDSIGNAL */

  // Pass j writes row j over row j - 2, which is read in the same cycle.
  always_comb begin
    t_in.first_word = t_first_word_r;
    t_in.last_word  = t_last_word_r;
    for (int i = 0; i < EWORD_BITS; i++) begin
      t_in.center[i] = t_odd_r[i/16] ? lb_rdata[0][i] : lb_rdata[1][i];
      t_in.top[i]    = t_top_is_center_r[i/16] ? t_in.center[i]
                     : (t_odd_r[i/16] ? lb_rdata[1][i] : lb_rdata[0][i]);
      t_in.bottom[i] = t_bottom_is_center_r[i/16] ? t_in.center[i] : t_new_r[i];
    end
  end

  fdb_fifo #(
      .WIDTH($bits(triple_t)),
      .DEPTH(TQ_DEPTH)
  ) u_tq (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(t_valid_r),
      .o_ready(tq_ready),
      .i_data (t_in),
      .o_valid(tq_valid),
      .i_ready(tq_pop),
      .o_data (tq_out),
      .o_level(tq_level)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      tq_used_r <= '0;
    end else begin
      tq_used_r <= tq_used_r + TQ_BITS'(step_emit) - TQ_BITS'(tq_pop);
    end
  end

  // ==========================================================================
  // Column serializer
  // ==========================================================================
  // Credits cover the output queue. The first column of a row emits nothing
  // of its own, and the last column reserves room for the pixel that the
  // edge repeat emits after it.
  logic                    ser_valid_r;
  triple_t                 ser_r;
  logic    [LANE_BITS-1:0] lane_r;
  logic    [  OQ_BITS-1:0] oq_used_r;
  logic                    col_go;
  logic                    col_first;
  logic                    col_last;
  logic    [  OQ_BITS-1:0] col_need;
  logic                    ser_load;
  logic                    oq_pop;

  assign col_first = ser_r.first_word && lane_r == '0;
  assign col_last  = ser_r.last_word && lane_r == '1;
  assign col_need  = col_first ? OQ_BITS'(0) : (col_last ? OQ_BITS'(2) : OQ_BITS'(1));
  assign col_go    = ser_valid_r && (int'(oq_used_r) + 2 <= OQ_DEPTH);
  assign ser_load  = tq_valid && (!ser_valid_r || (col_go && lane_r == '1));
  assign tq_pop    = ser_load;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ser_valid_r <= 1'b0;
      lane_r      <= '0;
      oq_used_r   <= '0;
    end else begin
      if (ser_load) begin
        ser_valid_r <= 1'b1;
      end else if (col_go && lane_r == '1) begin
        ser_valid_r <= 1'b0;
      end
      if (col_go) begin
        lane_r <= lane_r + 1'b1;
      end
      oq_used_r <= oq_used_r + (col_go ? col_need : OQ_BITS'(0)) - OQ_BITS'(oq_pop);
    end
  end

  always_ff @(posedge i_clk) begin
    if (ser_load) begin
      ser_r <= tq_out;
    end
  end

  // ==========================================================================
  // Column sort
  // ==========================================================================
  // Keys are sorted, so the median is one of the nine entries and a filled
  // crack takes the tag of the entry it copies.
  typedef struct packed {
    key_t lo;
    key_t mid;
    key_t hi;
  } sorted_t;

  function automatic sorted_t sort3(input key_t a, input key_t b, input key_t c);
    key_t    lo_ab;
    key_t    hi_ab;
    sorted_t out;
    lo_ab   = (a < b) ? a : b;
    hi_ab   = (a < b) ? b : a;
    out.hi  = (hi_ab > c) ? hi_ab : c;
    out.lo  = (lo_ab < c) ? lo_ab : c;
    out.mid = (hi_ab > c) ? ((lo_ab > c) ? lo_ab : c) : hi_ab;
    return out;
  endfunction

  logic    c1_valid_r;
  logic    c1_first_r;
  logic    c1_last_r;
  key_t    c1_top_r;
  key_t    c1_center_r;
  key_t    c1_bottom_r;
  logic    c2_valid_r;
  logic    c2_right_r;
  logic    c2_first_r;
  logic    c2_last_r;
  sorted_t c2_col_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      c1_valid_r <= 1'b0;
      c2_valid_r <= 1'b0;
      c2_right_r <= 1'b0;
    end else begin
      c1_valid_r <= col_go;
      c2_valid_r <= c1_valid_r;
      c2_right_r <= c1_valid_r && !c1_first_r;
    end
  end

  always_ff @(posedge i_clk) begin
    c1_first_r  <= col_first;
    c1_last_r   <= col_last;
    c1_top_r    <= depth_key(ser_r.top[lane_r*ENTRY_BITS+:ENTRY_BITS]);
    c1_center_r <= depth_key(ser_r.center[lane_r*ENTRY_BITS+:ENTRY_BITS]);
    c1_bottom_r <= depth_key(ser_r.bottom[lane_r*ENTRY_BITS+:ENTRY_BITS]);
    c2_first_r  <= c1_first_r;
    c2_last_r   <= c1_last_r;
    c2_col_r    <= sort3(c1_top_r, c1_center_r, c1_bottom_r);
  end

  // ==========================================================================
  // Window and median
  // ==========================================================================
  // Columns are sorted, so the median of nine is the median of the largest
  // low, the median middle and the smallest high.
  sorted_t win_left_r;
  sorted_t win_center_r;
  logic    pend_r;
  sorted_t win_right;
  logic    emit;
  logic    c3_valid_r;
  logic    c3_last_r;
  key_t    c3_lo_r;
  key_t    c3_mid_r;
  key_t    c3_hi_r;
  logic    c4_valid_r;
  logic    c4_last_r;
  key_t    c4_key_r;

  function automatic key_t max3(input key_t a, input key_t b, input key_t c);
    key_t m;
    m = (a > b) ? a : b;
    return (m > c) ? m : c;
  endfunction

  function automatic key_t min3(input key_t a, input key_t b, input key_t c);
    key_t m;
    m = (a < b) ? a : b;
    return (m < c) ? m : c;
  endfunction

  function automatic key_t med3(input key_t a, input key_t b, input key_t c);
    key_t lo_ab;
    key_t hi_ab;
    lo_ab = (a < b) ? a : b;
    hi_ab = (a < b) ? b : a;
    return (hi_ab < c) ? hi_ab : ((lo_ab > c) ? lo_ab : c);
  endfunction

  // The edge repeat after a row's last column is the row's last code.
  assign emit      = c2_valid_r ? (!c2_first_r || pend_r) : pend_r;
  // The right column's select has its own register, because c2_valid_r
  // drives the whole window and arrives late through its buffers.
  assign win_right = c2_right_r ? c2_col_r : win_center_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pend_r     <= 1'b0;
      c3_valid_r <= 1'b0;
      c4_valid_r <= 1'b0;
    end else begin
      if (c2_valid_r) begin
        pend_r <= c2_last_r;
      end else if (pend_r) begin
        pend_r <= 1'b0;
      end
      c3_valid_r <= emit;
      c4_valid_r <= c3_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (c2_valid_r) begin
      if (c2_first_r) begin
        win_left_r   <= c2_col_r;
        win_center_r <= c2_col_r;
      end else begin
        win_left_r   <= win_center_r;
        win_center_r <= c2_col_r;
      end
    end
    c3_lo_r   <= max3(win_left_r.lo, win_center_r.lo, win_right.lo);
    c3_mid_r  <= med3(win_left_r.mid, win_center_r.mid, win_right.mid);
    c3_hi_r   <= min3(win_left_r.hi, win_center_r.hi, win_right.hi);
    c3_last_r <= pend_r;
    c4_key_r  <= med3(c3_lo_r, c3_mid_r, c3_hi_r);
    c4_last_r <= c3_last_r;
  end

  // ==========================================================================
  // Output queue
  // ==========================================================================
  logic oq_ready;
  /* verilator lint_off UNUSEDSIGNAL */
  logic [$clog2(OQ_DEPTH+1)-1:0] oq_level;  // credits track the queue instead
  /* verilator lint_on UNUSEDSIGNAL */

  fdb_fifo #(
      .WIDTH(ENTRY_BITS + 1),
      .DEPTH(OQ_DEPTH)
  ) u_oq (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(c4_valid_r),
      .o_ready(oq_ready),
      .i_data ({c4_last_r, key_entry(c4_key_r)}),
      .o_valid(o_med_valid),
      .i_ready(i_med_ready),
      .o_data ({o_med_last, o_med_code, o_med_tag}),
      .o_level(oq_level)
  );

  assign oq_pop = o_med_valid && i_med_ready;
  assign o_busy = active_r || wq_used_r != '0 || final_pass_r || t_valid_r || tq_used_r != '0
               || ser_valid_r || pend_r || oq_used_r != '0;
  assign o_frames = frame_r;

  // ==========================================================================
  // Assertions
  // ==========================================================================
`ifndef SYNTHESIS
  a_wq_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_pf_rvalid |-> wq_ready)
  else $error("median %0d: word queue overflow", INDEX);
  a_tq_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) t_valid_r |-> tq_ready)
  else $error("median %0d: triple queue overflow", INDEX);
  a_oq_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) c4_valid_r |-> oq_ready)
  else $error("median %0d: output queue overflow", INDEX);
  a_oq_credit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) int'(oq_used_r) <= OQ_DEPTH)
  else $error("median %0d: output credits out of range", INDEX);
  a_gnt_on_req :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_pf_gnt |-> req)
  else $error("median %0d: grant without a request", INDEX);
  a_out_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (o_med_valid && !i_med_ready) |=> o_med_valid && $stable(
      o_med_code
  ) && $stable(
      o_med_tag
  ) && $stable(
      o_med_last
  ))
  else $error("median %0d: output changed while stalled", INDEX);
  a_hole_tag :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (o_med_valid && o_med_code == '0) |-> !o_med_tag)
  else $error("median %0d: hole with tag 1", INDEX);
  a_valid_in_reset :
  assert property (@(posedge i_clk) !i_rst_n |=> !o_med_valid && !o_pf_req)
  else $error("median %0d: valid during reset", INDEX);
  a_first_is_second_or_later :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (c2_valid_r && c2_first_r) |-> !c2_last_r)
  else $error("median %0d: row of one column", INDEX);
  a_last_alone :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (c2_valid_r && pend_r) |-> c2_first_r)
  else $error("median %0d: edge repeat met a column of the same row", INDEX);
  a_right_select :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) c2_right_r == (c2_valid_r && !c2_first_r))
  else $error("median %0d: window select copy disagrees", INDEX);
  a_base_next :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (i_pf_gnt && word_last && row_r == height_r - 1'b1) |-> base_next_r == base_r + ROW_BITS'(
      height_r
  ))
  else $error("median %0d: frame base stepped from a stale sum", INDEX);

  // The warper finishes the frame before the post-filter leaves it, and runs
  // at most the band ahead of the row being read.
  logic signed [ROW_BITS-1:0] final_distance;

  assign final_distance = final_margin;

  a_final_distance :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (int'(final_distance) >= -MAX_HEIGHT) && (int'(final_distance) <= DBAND_ROWS))
  else $error("median %0d: done rows %0d too far from %0d", INDEX, done_rows_r, final_need_r);
`endif

endmodule
