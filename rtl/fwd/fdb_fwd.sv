// ============================================================================
// fdb_fwd.sv : forward depth warper with z-test
// ============================================================================

module fdb_fwd
  import fdb_pkg::*;
#(
    parameter int INDEX = 0
) (
    input logic        i_clk,
    input logic        i_rst_n,
    input bank_t [1:0] i_bank,

    // Strip slots of this warper's reference
    input strip_t [STRIP_SLOTS-1:0] i_strip,

    // Depth stream
    input  logic                  i_dep_valid,
    output logic                  o_dep_ready,
    input  logic [DWORD_BITS-1:0] i_dep_data,

    // Drop events
    output logic o_band_drop,
    output logic o_band_drop_bank,

    // Depth band
    input  logic                       i_band_init_done,
    input  logic [       ROW_BITS-1:0] i_clr_rows,
    output logic                       o_band_ren,
    output logic [DBAND_SLOT_BITS-1:0] o_band_rslot,
    output logic [  WORD_IDX_BITS-1:0] o_band_rword,
    input  logic [     EWORD_BITS-1:0] i_band_rdata,
    output logic                       o_band_wen,
    output logic [DBAND_SLOT_BITS-1:0] o_band_wslot,
    output logic [  WORD_IDX_BITS-1:0] o_band_wword,
    output logic [     EWORD_BITS-1:0] o_band_wdata,
    output logic                       o_band_wnext,
    output logic [  WORD_IDX_BITS-1:0] o_band_wnext_word,
    input  logic                       i_band_hold,

    // Source rows warped and written back, running count
    output logic [ROW_BITS-1:0] o_done_rows,
    output logic                o_busy
);

  localparam int LANE_BITS = $clog2(WORD_PIX);
  localparam int TAG_BITS = 3;
  localparam int ZQ_DEPTH = PROJ_LAT + 4;
  localparam int ZQ_BITS = $clog2(ZQ_DEPTH + 1);
  localparam int ROUND_BITS = POS_BITS + 1;
  localparam int TPOS_BITS = POS_BITS - POS_FRAC + 1;
  localparam int DY_BITS = TPOS_BITS + 1;
  localparam int SLOT_CALC = DBAND_SLOT_BITS + 2;
  localparam int EYE = INDEX % 2;

  typedef logic [DBAND_SLOT_BITS-1:0] slot_t;
  typedef logic [WORD_IDX_BITS-1:0] word_t;
  typedef logic signed [TPOS_BITS-1:0] tpos_t;

  // ==========================================================================
  // Frame sequencing
  // ==========================================================================
  logic [       SEQ_BITS-1:0] frame_r;
  logic                       frame_active_r;
  logic                       frame_bank_r;
  logic [       DIM_BITS-1:0] width_r;
  logic [       DIM_BITS-1:0] height_r;
  logic [       ROW_BITS-1:0] frame_base_r;
  logic                       frame_start;
  logic                       frame_end;

  logic [ STRIP_RUN_BITS-1:0] strip_base_r;
  logic [STRIP_LOG2_BITS-1:0] strip_log2_r;
  logic [ STRIP_IDX_BITS-1:0] strips_r;

  assign frame_start = !frame_active_r && i_band_init_done && i_bank[frame_r[0]].valid
                    && i_bank[frame_r[0]].job.seq == frame_r;

  // ==========================================================================
  // Row announcement
  // ==========================================================================
  // Row s is announced once the previous row's first pixel is in, and only
  // when the ring slot of target row s + BAND has been cleared.
  logic [                ROW_BITS-1:0] clr_rows_r;
  logic                                slot_free_r;
  logic [                DIM_BITS-1:0] ann_row_r;
  logic [                ROW_BITS-1:0] ann_run_r;
  logic                                nxt_valid_r;
  logic [$clog2(PROJ_ROW_SETUP+1)-1:0] nxt_wait_r;
  logic                                cur_valid_r;
  logic [                  X_BITS-1:0] cur_x_r;
  logic                                strip_ready_r;
  logic                                announce;
  logic                                promote;
  logic                                feed;
  logic                                feed_last;
  logic [                ROW_BITS-1:0] slot_margin;

  assign slot_margin = clr_rows_r + ROW_BITS'(DBAND_ROWS) - ann_run_r - ROW_BITS'(BAND);
  assign announce    = frame_active_r && (ann_row_r < height_r) && !nxt_valid_r
                    && (!cur_valid_r || cur_x_r != '0) && slot_free_r && strip_ready_r;
  assign promote     = nxt_valid_r && (int'(nxt_wait_r) >= PROJ_ROW_SETUP)
                    && (!cur_valid_r || (feed && feed_last));
  assign frame_end = frame_active_r && (ann_row_r == height_r) && !nxt_valid_r && !cur_valid_r;

  // Free-slot check
  // The cleared-row count and the check are registered to keep the
  // post-filter count off the announcement path, so a cleared slot is seen
  // two cycles later. The check already counts a row announced in the cycle
  // it is formed.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      clr_rows_r  <= '0;
      slot_free_r <= 1'b0;
    end else begin
      clr_rows_r <= i_clr_rows;
      slot_free_r <= !slot_margin[ROW_BITS-1] && (announce ? slot_margin > ROW_BITS'(1)
                                                           : slot_margin != '0);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      frame_r        <= '0;
      frame_active_r <= 1'b0;
      frame_bank_r   <= 1'b0;
      frame_base_r   <= '0;
      width_r        <= '0;
      height_r       <= '0;
      strip_base_r   <= '0;
      strip_log2_r   <= '0;
      strips_r       <= '0;
      ann_row_r      <= '0;
      ann_run_r      <= '0;
      nxt_valid_r    <= 1'b0;
      nxt_wait_r     <= '0;
      cur_valid_r    <= 1'b0;
      cur_x_r        <= '0;
    end else begin
      if (frame_start) begin
        frame_active_r <= 1'b1;
        frame_bank_r   <= frame_r[0];
        width_r        <= i_bank[frame_r[0]].job.width;
        height_r       <= i_bank[frame_r[0]].job.height;
        strip_base_r   <= i_bank[frame_r[0]].strip_base;
        strip_log2_r   <= i_bank[frame_r[0]].job.strip_log2;
        strips_r       <= i_bank[frame_r[0]].job.strips;
        ann_row_r      <= '0;
        ann_run_r      <= frame_base_r;
      end else if (frame_end) begin
        frame_active_r <= 1'b0;
        frame_r        <= frame_r + 1'b1;
        frame_base_r   <= frame_base_r + ROW_BITS'(height_r);
      end

      if (announce) begin
        nxt_valid_r <= 1'b1;
        nxt_wait_r  <= '0;
        ann_row_r   <= ann_row_r + 1'b1;
        ann_run_r   <= ann_run_r + 1'b1;
      end else if (promote) begin
        nxt_valid_r <= 1'b0;
      end else if (nxt_valid_r && int'(nxt_wait_r) < PROJ_ROW_SETUP) begin
        nxt_wait_r <= nxt_wait_r + 1'b1;
      end

      if (promote) begin
        cur_valid_r <= 1'b1;
        cur_x_r     <= '0;
      end else if (feed) begin
        cur_x_r <= cur_x_r + 1'b1;
        if (feed_last) begin
          cur_valid_r <= 1'b0;
        end
      end
    end
  end

  // ==========================================================================
  // Strip of the next row
  // ==========================================================================
  // The strip, running number and slot of the next row are formed in three
  // register steps after each announcement or frame start. strip_wait_r
  // covers those steps, so the slot check and the map select never see a
  // stale row.
  localparam int MAP_HALF = MAP_BITS / 2;
  localparam int MAP_SELECTS = 36;

  typedef logic [STRIP_SLOT_BITS-1:0] strip_slot_t;

  job_t                      strip_job;
  logic [STRIP_IDX_BITS-1:0] row_strip_r;
  logic [STRIP_RUN_BITS-1:0] row_run_r;
  logic [               1:0] strip_wait_r;
  logic                      row_slot_valid;
  logic [STRIP_RUN_BITS-1:0] row_slot_run;

  always_comb begin
    strip_job            = '0;
    strip_job.strip_log2 = strip_log2_r;
    strip_job.strips     = strips_r;
  end

  assign row_slot_valid = i_strip[row_run_r[STRIP_SLOT_BITS-1:0]].fwd_valid;
  assign row_slot_run   = i_strip[row_run_r[STRIP_SLOT_BITS-1:0]].run;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      row_strip_r   <= '0;
      row_run_r     <= '0;
      strip_wait_r  <= '1;
      strip_ready_r <= 1'b0;
    end else begin
      row_strip_r <= strip_of_row(Y_BITS'(ann_row_r), strip_job);
      row_run_r   <= strip_base_r + STRIP_RUN_BITS'(row_strip_r);
      if (frame_start || announce) begin
        strip_wait_r <= '1;
      end else if (strip_wait_r != '0) begin
        strip_wait_r <= strip_wait_r - 1'b1;
      end
      strip_ready_r <= !frame_start && !announce && strip_wait_r <= 2'd1
                    && row_slot_valid && row_slot_run == row_run_r;
    end
  end

  // Map select
  // The slot select is copied once per half map entry, so that no register
  // drives the whole map multiplexer. It moves to the next row's slot three
  // cycles after an announcement, when the evaluator has taken the map.
  (* keep *) strip_slot_t [MAP_SELECTS-1:0] map_slot_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      map_slot_r <= '0;
    end else begin
      map_slot_r <= {MAP_SELECTS{row_run_r[STRIP_SLOT_BITS-1:0]}};
    end
  end

  // Evaluator announcement
  // The announcement reaches the evaluator a cycle late from its own
  // registers, to keep the row check off the evaluator's row logic. The row
  // setup window has room for the extra cycle.
  logic              proj_row_valid_r;
  logic [Y_BITS-1:0] proj_row_y_r;
  map_t              proj_map;

  always_comb begin
    for (int k = 0; k < 9; k++) begin
      for (int h = 0; h < 2; h++) begin
        proj_map.h0[k][h*MAP_HALF+:MAP_HALF] =
            i_strip[map_slot_r[2*k+h]].fwd[EYE].h0[k][h*MAP_HALF+:MAP_HALF];
        proj_map.h1[k][h*MAP_HALF+:MAP_HALF] =
            i_strip[map_slot_r[18+2*k+h]].fwd[EYE].h1[k][h*MAP_HALF+:MAP_HALF];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      proj_row_valid_r <= 1'b0;
    end else begin
      proj_row_valid_r <= announce;
    end
  end

  always_ff @(posedge i_clk) begin
    if (announce) begin
      proj_row_y_r <= Y_BITS'(ann_row_r);
    end
  end

  // Strip tag of the announced and the fed row
  logic nxt_strip_r;
  logic cur_strip_r;

  always_ff @(posedge i_clk) begin
    if (announce) begin
      nxt_strip_r <= row_strip_r[0];
    end
    if (promote) begin
      cur_strip_r <= nxt_strip_r;
    end
  end

  // ==========================================================================
  // Depth beats and credits
  // ==========================================================================
  logic                   beat_valid_r;
  logic  [DWORD_BITS-1:0] beat_r;
  logic  [   ZQ_BITS-1:0] credit_used_r;
  logic                   zq_pop;
  logic                   beat_take;
  code_t                  feed_code;

  assign feed_code   = beat_r[cur_x_r[LANE_BITS-1:0]*DEPTH_BITS+:DEPTH_BITS];
  assign feed        = cur_valid_r && beat_valid_r && (int'(credit_used_r) < ZQ_DEPTH);
  assign feed_last   = (DIM_BITS'(cur_x_r) == width_r - 1'b1);
  assign beat_take   = i_dep_valid && o_dep_ready;
  assign o_dep_ready = i_rst_n && (!beat_valid_r || (feed && cur_x_r[LANE_BITS-1:0] == '1));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      beat_valid_r  <= 1'b0;
      credit_used_r <= '0;
    end else begin
      if (beat_take) begin
        beat_valid_r <= 1'b1;
      end else if (feed && cur_x_r[LANE_BITS-1:0] == '1) begin
        beat_valid_r <= 1'b0;
      end
      credit_used_r <= credit_used_r + ZQ_BITS'(feed) - ZQ_BITS'(zq_pop);
    end
  end

  always_ff @(posedge i_clk) begin
    if (beat_take) begin
      beat_r <= i_dep_data;
    end
  end

  // ==========================================================================
  // Projective evaluator
  // ==========================================================================
  logic                       pr_valid;
  logic                       pr_ok;
  pos_t                       pr_u;
  pos_t                       pr_v;
  logic                       pr_u_guard;
  logic                       pr_v_guard;
  code_t                      pr_code;
  logic        [  Y_BITS-1:0] pr_y;
  logic        [TAG_BITS-1:0] pr_tag;

  // The warper has no use for the evaluator's W and x outputs.
  /* verilator lint_off UNUSEDSIGNAL */
  logic signed [MAP_BITS-1:0] pr_w;
  logic        [  X_BITS-1:0] pr_x;
  /* verilator lint_on UNUSEDSIGNAL */

  fdb_proj #(
      .TAG_BITS(TAG_BITS),
      .INDEX   (INDEX),
      .MESH    (0)
  ) u_proj (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_map       (proj_map),
      .i_row_valid (proj_row_valid_r),
      .i_row_y     (proj_row_y_r),
      .i_valid     (feed),
      .i_x         (cur_x_r),
      .i_code      (feed_code),
      .i_tag       ({frame_bank_r, cur_strip_r, feed_last}),
      .i_seed_valid(1'b0),
      .i_seed      ('0),
      .i_cell_first(1'b0),
      .o_valid     (pr_valid),
      .o_ok        (pr_ok),
      .o_u         (pr_u),
      .o_v         (pr_v),
      .o_u_guard   (pr_u_guard),
      .o_v_guard   (pr_v_guard),
      .o_w         (pr_w),
      .o_code      (pr_code),
      .o_x         (pr_x),
      .o_y         (pr_y),
      .o_tag       (pr_tag)
  );

  // ==========================================================================
  // Z-test queue
  // ==========================================================================
  typedef struct packed {
    logic              bank;
    logic              strip;
    logic              last;
    logic              live;
    pos_t              u;
    pos_t              v;
    logic              u_guard;
    logic              v_guard;
    code_t             code;
    logic [Y_BITS-1:0] row;
  } zq_t;

  zq_t                           zq_in;
  zq_t                           zq_out;
  logic                          zq_valid;
  logic                          zq_ready;
  /* verilator lint_off UNUSEDSIGNAL */
  logic [$clog2(ZQ_DEPTH+1)-1:0] zq_level;  // credits track the queue instead
  /* verilator lint_on UNUSEDSIGNAL */

  assign zq_in = '{
          bank: pr_tag[2],
          strip: pr_tag[1],
          last: pr_tag[0],
          live: pr_ok && pr_code != '0,
          u: pr_u,
          v: pr_v,
          u_guard: pr_u_guard,
          v_guard: pr_v_guard,
          code: pr_code,
          row: pr_y
      };

  fdb_fifo #(
      .WIDTH($bits(zq_t)),
      .DEPTH(ZQ_DEPTH)
  ) u_zq (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(pr_valid),
      .o_ready(zq_ready),
      .i_data (zq_in),
      .o_valid(zq_valid),
      .i_ready(zq_pop),
      .o_data (zq_out),
      .o_level(zq_level)
  );

  // ==========================================================================
  // Target pixel
  // ==========================================================================
  logic               hold;
  logic               flush_pend_r;
  logic               a_advance;
  logic               a_valid_r;
  logic               a_bank_r;
  logic               a_strip_r;
  logic               a_last_r;
  logic               a_live_r;
  tpos_t              a_tx_r;
  tpos_t              a_ty_r;
  code_t              a_code_r;
  logic  [Y_BITS-1:0] a_row_r;

  // The pixel is rounded once from the evaluator's product. Taking one off
  // the half-pixel offset when the guard bit is set undoes the half step that
  // the rounding of u already added.
  function automatic tpos_t target_pixel(input pos_t pos, input logic guard);
    logic [ROUND_BITS-1:0] sum;
    sum = ROUND_BITS'(pos) + ROUND_BITS'((1 << (POS_FRAC - 1)) - 1) + ROUND_BITS'(!guard);
    return tpos_t'(sum >> POS_FRAC);
  endfunction

  assign hold      = i_band_hold;
  assign a_advance = !hold && !flush_pend_r;
  assign zq_pop    = zq_valid && a_advance;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      a_valid_r <= 1'b0;
    end else if (a_advance) begin
      a_valid_r <= zq_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    if (a_advance) begin
      a_bank_r  <= zq_out.bank;
      a_strip_r <= zq_out.strip;
      a_last_r  <= zq_out.last;
      a_live_r  <= zq_out.live;
      a_tx_r    <= target_pixel(zq_out.u, zq_out.u_guard);
      a_ty_r    <= target_pixel(zq_out.v, zq_out.v_guard);
      a_code_r  <= zq_out.code;
      a_row_r   <= zq_out.row;
    end
  end

  // ==========================================================================
  // Frame and band checks
  // ==========================================================================
  typedef enum logic [1:0] {
    OP_NONE  = 2'd0,
    OP_PIX   = 2'd1,
    OP_FLUSH = 2'd2
  } op_kind_e;

  typedef struct packed {
    op_kind_e             kind;
    slot_t                slot;
    word_t                word;
    logic [LANE_BITS-1:0] lane;
    entry_t               entry;
  } op_t;

  logic                        in_frame;
  logic signed [  DY_BITS-1:0] dy;
  logic                        in_band;
  logic signed [SLOT_CALC-1:0] slot_raw;
  slot_t                       slot_wrapped;
  slot_t                       zslot_r;
  op_t                         op_r;
  op_t                         op_b;
  logic                        drop_r;
  logic                        drop_bank_r;

  assign in_frame = (a_tx_r >= 0) && (a_tx_r < tpos_t'(i_bank[a_bank_r].job.width))
                 && (a_ty_r >= 0) && (a_ty_r < tpos_t'(i_bank[a_bank_r].job.height));
  assign dy = DY_BITS'(a_ty_r) - DY_BITS'($signed({1'b0, a_row_r}));
  assign in_band = (dy <= DY_BITS'(BAND)) && (dy >= -DY_BITS'(BAND));
  assign slot_raw = SLOT_CALC'($signed({1'b0, zslot_r})) + SLOT_CALC'(dy);

  always_comb begin
    if (slot_raw < 0) begin
      slot_wrapped = slot_t'(slot_raw + SLOT_CALC'(DBAND_ROWS));
    end else if (slot_raw >= SLOT_CALC'(DBAND_ROWS)) begin
      slot_wrapped = slot_t'(slot_raw - SLOT_CALC'(DBAND_ROWS));
    end else begin
      slot_wrapped = slot_t'(slot_raw);
    end
  end

  always_comb begin
    op_b      = '0;
    op_b.kind = OP_NONE;
    if (flush_pend_r) begin
      op_b.kind = OP_FLUSH;
    end else if (a_valid_r && a_live_r && in_frame && in_band) begin
      op_b.kind  = OP_PIX;
      op_b.slot  = slot_wrapped;
      op_b.word  = word_t'(a_tx_r >>> LANE_BITS);
      op_b.lane  = a_tx_r[LANE_BITS-1:0];
      op_b.entry = '{code: a_code_r, tag: a_strip_r};
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      op_r.kind    <= OP_NONE;
      flush_pend_r <= 1'b0;
      zslot_r      <= '0;
      drop_r       <= 1'b0;
      drop_bank_r  <= 1'b0;
    end else if (!hold) begin
      op_r.kind <= op_b.kind;
      if (flush_pend_r) begin
        flush_pend_r <= 1'b0;
        zslot_r      <= (int'(zslot_r) == DBAND_ROWS - 1) ? '0 : zslot_r + 1'b1;
      end else if (a_valid_r && a_last_r) begin
        flush_pend_r <= 1'b1;
      end
      drop_r      <= !flush_pend_r && a_valid_r && a_live_r && in_frame && !in_band;
      drop_bank_r <= a_bank_r;
    end else begin
      drop_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!hold) begin
      op_r.slot  <= op_b.slot;
      op_r.word  <= op_b.word;
      op_r.lane  <= op_b.lane;
      op_r.entry <= op_b.entry;
    end
  end

  assign o_band_drop      = drop_r;
  assign o_band_drop_bank = drop_bank_r;

  // ==========================================================================
  // Z-test read stage
  // ==========================================================================
  // The write-back register holds the newest word. An op that hits the word
  // it will hold next cycle reads nothing from the band.
  //
  // The hit selects the forwarded word for every data bit, so it is copied
  // once per pair of lanes. m_hit_r itself only steers the write-back.
  localparam int HIT_LANES = 2;
  localparam int HIT_COPIES = WORD_PIX / HIT_LANES;
  localparam int HIT_SLICE = HIT_LANES * ENTRY_BITS;

  op_t                    m_r;
  logic                   m_pix_r;
  logic                   m_flush_r;
  logic                   m_hit_r;
  (* keep *)logic  [HIT_COPIES-1:0] m_hit_copy_r;
  logic                   wb_valid_r;
  slot_t                  wb_slot_r;
  word_t                  wb_word_r;
  logic  [EWORD_BITS-1:0] wb_data_r;
  logic                   wb_valid_nxt;
  word_t                  wb_word_nxt;
  logic                   issue;
  logic                   hit_nxt;

  assign issue = !hold && op_r.kind != OP_NONE;

  // The band access and the post-filter's grant wait on this check, so it
  // uses its own lightly loaded copies of the op kind and compares before
  // it selects.
  always_comb begin
    wb_valid_nxt = wb_valid_r;
    wb_word_nxt  = wb_word_r;
    if (m_pix_r) begin
      wb_valid_nxt = 1'b1;
      wb_word_nxt  = m_r.word;
    end else if (m_flush_r) begin
      wb_valid_nxt = 1'b0;
    end
  end

  assign hit_nxt = m_pix_r ? (m_r.slot == op_r.slot && m_r.word == op_r.word)
                 : !m_flush_r && wb_valid_r && wb_slot_r == op_r.slot && wb_word_r == op_r.word;

  assign o_band_ren = issue && op_r.kind == OP_PIX && !hit_nxt;
  assign o_band_rslot = op_r.slot;
  assign o_band_rword = op_r.word;
  assign o_band_wnext = issue && wb_valid_nxt && (op_r.kind == OP_FLUSH || !hit_nxt);
  assign o_band_wnext_word = wb_word_nxt;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      m_r.kind  <= OP_NONE;
      m_pix_r   <= 1'b0;
      m_flush_r <= 1'b0;
    end else begin
      m_r.kind  <= issue ? op_r.kind : OP_NONE;
      m_pix_r   <= issue && op_r.kind == OP_PIX;
      m_flush_r <= issue && op_r.kind == OP_FLUSH;
    end
  end

  always_ff @(posedge i_clk) begin
    m_r.slot  <= op_r.slot;
    m_r.word  <= op_r.word;
    m_r.lane  <= op_r.lane;
    m_r.entry <= op_r.entry;
    m_hit_r   <= hit_nxt;
  end

  always_ff @(posedge i_clk) begin
    m_hit_copy_r <= {HIT_COPIES{hit_nxt}};
  end

  // ==========================================================================
  // Merge and write-back
  // ==========================================================================
  // A word written back in the cycle its read was issued returns stale data,
  // so the last write-back is kept and forwarded.
  logic                   ev_valid_r;
  slot_t                  ev_slot_r;
  word_t                  ev_word_r;
  logic  [EWORD_BITS-1:0] ev_data_r;
  (* keep *)logic  [HIT_COPIES-1:0] ev_hit_copy_r;
  logic  [EWORD_BITS-1:0] base;
  logic  [EWORD_BITS-1:0] merged;
  logic  [  WORD_PIX-1:0] wb_nearer;
  logic  [  WORD_PIX-1:0] ev_nearer;
  logic  [  WORD_PIX-1:0] rd_nearer;
  logic  [  WORD_PIX-1:0] lane_write;
  logic                   ev_hit_nxt;
  logic                   evict;
  logic  [  ROW_BITS-1:0] done_rows_r;

  // Eviction hit
  // The evicted word's address is known a cycle ahead, so its hit is
  // registered and copied like the write-back hit to keep the address
  // compare off the merge.
  assign ev_hit_nxt = evict && wb_slot_r == op_r.slot && wb_word_r == op_r.word;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ev_hit_copy_r <= '0;
    end else begin
      ev_hit_copy_r <= {HIT_COPIES{ev_hit_nxt}};
    end
  end

  // Lane merge
  // The op's key is compared with every lane of all three candidate words
  // at once, and the hit selects only the result. This keeps the lane
  // select and the forwarding select off the compare.
  key_t m_key;

  assign m_key = depth_key(m_r.entry);

  always_comb begin
    for (int l = 0; l < WORD_PIX; l++) begin
      wb_nearer[l] = m_key > depth_key(wb_data_r[l*ENTRY_BITS+:ENTRY_BITS]);
      ev_nearer[l] = m_key > depth_key(ev_data_r[l*ENTRY_BITS+:ENTRY_BITS]);
      rd_nearer[l] = m_key > depth_key(i_band_rdata[l*ENTRY_BITS+:ENTRY_BITS]);
    end
  end

  always_comb begin
    for (int s = 0; s < HIT_COPIES; s++) begin
      if (m_hit_copy_r[s]) begin
        base[s*HIT_SLICE+:HIT_SLICE] = wb_data_r[s*HIT_SLICE+:HIT_SLICE];
        lane_write[s*HIT_LANES+:HIT_LANES] = wb_nearer[s*HIT_LANES+:HIT_LANES];
      end else if (ev_hit_copy_r[s]) begin
        base[s*HIT_SLICE+:HIT_SLICE] = ev_data_r[s*HIT_SLICE+:HIT_SLICE];
        lane_write[s*HIT_LANES+:HIT_LANES] = ev_nearer[s*HIT_LANES+:HIT_LANES];
      end else begin
        base[s*HIT_SLICE+:HIT_SLICE] = i_band_rdata[s*HIT_SLICE+:HIT_SLICE];
        lane_write[s*HIT_LANES+:HIT_LANES] = rd_nearer[s*HIT_LANES+:HIT_LANES];
      end
    end
    for (int l = 0; l < WORD_PIX; l++) begin
      if (lane_write[l] && m_r.lane == LANE_BITS'(l)) begin
        merged[l*ENTRY_BITS+:ENTRY_BITS] = m_r.entry;
      end else begin
        merged[l*ENTRY_BITS+:ENTRY_BITS] = base[l*ENTRY_BITS+:ENTRY_BITS];
      end
    end
  end

  assign evict = wb_valid_r && (m_r.kind == OP_FLUSH || (m_r.kind == OP_PIX && !m_hit_r));

  assign o_band_wen = evict;
  assign o_band_wslot = wb_slot_r;
  assign o_band_wword = wb_word_r;
  assign o_band_wdata = wb_data_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wb_valid_r  <= 1'b0;
      ev_valid_r  <= 1'b0;
      done_rows_r <= '0;
    end else begin
      wb_valid_r <= wb_valid_nxt;
      ev_valid_r <= evict;
      if (m_r.kind == OP_FLUSH) begin
        done_rows_r <= done_rows_r + 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (m_r.kind == OP_PIX) begin
      wb_slot_r <= m_r.slot;
      wb_word_r <= m_r.word;
      wb_data_r <= merged;
    end
    ev_slot_r <= wb_slot_r;
    ev_word_r <= wb_word_r;
    ev_data_r <= wb_data_r;
  end

  assign o_done_rows = done_rows_r;
  assign o_busy      = frame_active_r || credit_used_r != '0 || a_valid_r || flush_pend_r
                    || op_r.kind != OP_NONE || m_r.kind != OP_NONE;

  // ==========================================================================
  // Assertions
  // ==========================================================================
`ifndef SYNTHESIS
  // Merge reference
  // The merge as one compare of the selected lane, after the band word, the
  // write-back and the evicted word are chosen by address.
  logic [EWORD_BITS-1:0] base_ref;
  logic [EWORD_BITS-1:0] merge_ref;

  always_comb begin
    if (m_hit_r) begin
      base_ref = wb_data_r;
    end else if (ev_valid_r && ev_slot_r == m_r.slot && ev_word_r == m_r.word) begin
      base_ref = ev_data_r;
    end else begin
      base_ref = i_band_rdata;
    end
    merge_ref = base_ref;
    if (depth_key(m_r.entry) > depth_key(base_ref[m_r.lane*ENTRY_BITS+:ENTRY_BITS])) begin
      merge_ref[m_r.lane*ENTRY_BITS+:ENTRY_BITS] = m_r.entry;
    end
  end

  a_zq_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) pr_valid |-> zq_ready)
  else $error("fwd %0d: z-test queue overflow", INDEX);
  a_credit_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) int'(credit_used_r) <= ZQ_DEPTH)
  else $error("fwd %0d: credit count out of range", INDEX);
  a_dep_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (i_dep_valid && !o_dep_ready) |=> i_dep_valid && $stable(
      i_dep_data
  ))
  else $error("fwd %0d: depth beat changed before it was taken", INDEX);
  a_hold_quiet :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) hold |-> !o_band_ren && !o_band_wnext)
  else $error("fwd %0d: band access under hold", INDEX);
  a_write_matches_plan :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_band_wnext |=> o_band_wen && o_band_wword == $past(
      o_band_wnext_word
  ))
  else $error("fwd %0d: write-back differs from its announcement", INDEX);
  a_no_self_forward :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (m_r.kind == OP_PIX && !m_hit_r) |-> !(wb_valid_r && wb_slot_r == m_r.slot
                                           && wb_word_r == m_r.word))
  else $error("fwd %0d: missed a write-back hit", INDEX);
  a_row_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (a_valid_r && a_advance && !a_last_r && zq_valid) |-> zq_out.row == a_row_r)
  else $error("fwd %0d: row changed without a last pixel", INDEX);
  a_feed_in_frame :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    feed |-> frame_active_r && DIM_BITS'(cur_x_r) < width_r)
  else $error("fwd %0d: pixel fed outside its frame", INDEX);
  a_kind_copies :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    m_pix_r == (m_r.kind == OP_PIX) && m_flush_r == (m_r.kind == OP_FLUSH))
  else $error("fwd %0d: op kind copies disagree", INDEX);
  a_run_at_start :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) frame_start |-> ann_run_r == frame_base_r)
  else $error("fwd %0d: announced row count off the frame base at frame start", INDEX);
  a_slot_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    announce |-> !slot_margin[ROW_BITS-1] && slot_margin != '0)
  else $error("fwd %0d: row announced without a free ring slot", INDEX);
  a_map_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) proj_row_valid_r |-> $stable(proj_map))
  else $error("fwd %0d: map changed before the evaluator took the row", INDEX);
  a_hit_copies :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) m_hit_copy_r == {HIT_COPIES{m_hit_r}})
  else $error("fwd %0d: write-back hit copies differ", INDEX);
  a_map_slot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    announce |-> map_slot_r == {MAP_SELECTS{row_run_r[STRIP_SLOT_BITS-1:0]}})
  else $error("fwd %0d: map select copies off the slot of the announced row", INDEX);
  a_ev_hit_copies :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    ev_hit_copy_r == {HIT_COPIES{ev_valid_r && ev_slot_r == m_r.slot && ev_word_r == m_r.word}})
  else $error("fwd %0d: eviction hit copies differ from the eviction address compare", INDEX);
  a_merge_form :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) m_r.kind == OP_PIX |-> merged == merge_ref)
  else $error("fwd %0d: lane merge differs from the single-lane compare", INDEX);
  a_ready_in_reset :
  assert property (@(posedge i_clk) !i_rst_n |-> !o_dep_ready)
  else $error("fwd %0d: ready during reset", INDEX);

  // Rows in flight
  // Every announced row keeps its running strip number here until o_done_rows
  // counts it. Rows are counted in announcement order.
  localparam int FLIGHT_ROWS = 8;

  logic        [STRIP_RUN_BITS-1:0] flight_run_r   [FLIGHT_ROWS];
  logic        [               3:0] flight_count_r;
  logic                             flight_pop;
  logic                             flight_held;
  logic        [      ROW_BITS-1:0] rows_left_r;
  logic signed [      ROW_BITS-1:0] done_lead;

  assign flight_pop = m_r.kind == OP_FLUSH;
  assign done_lead  = done_rows_r - rows_left_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      flight_count_r <= '0;
      rows_left_r    <= '0;
    end else begin
      flight_count_r <= flight_count_r + 4'(announce) - 4'(flight_pop);
      if (pr_valid && pr_tag[0]) begin
        rows_left_r <= rows_left_r + 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (flight_pop) begin
      for (int i = 0; i < FLIGHT_ROWS - 1; i++) begin
        flight_run_r[i] <= flight_run_r[i+1];
      end
    end
    if (announce) begin
      flight_run_r[int'(flight_count_r)-int'(flight_pop)] <= row_run_r;
    end
  end

  always_comb begin
    flight_held = 1'b1;
    for (int i = 0; i < FLIGHT_ROWS; i++) begin
      if (i < int'(flight_count_r)) begin
        flight_held &= i_strip[flight_run_r[i][STRIP_SLOT_BITS-1:0]].fwd_valid
                     && i_strip[flight_run_r[i][STRIP_SLOT_BITS-1:0]].run == flight_run_r[i];
      end
    end
  end

  a_strip_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    announce |-> row_slot_valid && row_slot_run == row_run_r)
  else $error("fwd %0d: row %0d started without the maps of run %0d", INDEX, ann_row_r, row_run_r);
  a_strip_of_row :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) announce |-> row_strip_r == strip_of_row(
      Y_BITS'(ann_row_r), strip_job
  ))
  else $error("fwd %0d: row %0d announced with a stale strip", INDEX, ann_row_r);
  a_strip_run :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    announce |-> row_run_r == strip_base_r + STRIP_RUN_BITS'(row_strip_r))
  else $error("fwd %0d: row %0d announced with a stale running strip", INDEX, ann_row_r);
  a_strip_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) flight_held)
  else $error("fwd %0d: strip slot released or rewritten under a row in flight", INDEX);
  a_flight_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    int'(flight_count_r) < FLIGHT_ROWS || !announce || flight_pop)
  else $error("fwd %0d: more rows in flight than tracked", INDEX);
  a_done_after_eval :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) done_lead <= 0)
  else $error("fwd %0d: row counted done before its last pixel left the evaluator", INDEX);

  // Rows are announced at most two bands past the cleared rows, and never
  // fall behind them.
  a_margin_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !slot_margin[ROW_BITS-1] && (slot_margin <= ROW_BITS'(2 * BAND)))
  else $error("fwd %0d: cleared rows %0d too far from row %0d", INDEX, clr_rows_r, ann_run_r);
`endif

endmodule
