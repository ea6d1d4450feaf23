// ============================================================================
// fdb_rev_row.sv : reverse warper frame, row and credit control
// ============================================================================

module fdb_rev_row
  import fdb_pkg::*;
  import fdb_rev_pkg::*;
#(
    parameter int INDEX = 0
) (
    input logic i_clk,
    input logic i_rst_n,

    input bank_t  [            1:0] i_bank,
    input strip_t [STRIP_SLOTS-1:0] i_strip,

    input  logic   i_seed_valid,
    output logic   o_seed_ready,
    input  mitem_t i_seed,

    input  logic      [ ROW_BITS-1:0] i_zr_rows,
    input  logic      [ DIM_BITS-1:0] i_zr_cols,
    output logic      [ ROW_BITS-1:0] o_zr_release,
    input  logic      [ ROW_BITS-1:0] i_tex_rows,
    input  logic      [CROW_BITS-1:0] i_tex_crows,
    output tex_need_t                 o_tex_need,

    input logic i_pop,
    input logic i_row_done,

    output logic              o_row_valid,
    output logic [Y_BITS-1:0] o_row_y,
    output map_t [1:0]        o_map,

    output logic                      o_take,
    output logic     [    X_BITS-1:0] o_x,
    output logic                      o_cell_first,
    output rev_tag_t                  o_tag,
    output mseed_t                    o_seed,
    output logic                      o_seed_send,
    output logic                      o_lit,
    output logic     [    Y_BITS-1:0] o_lo,
    output logic     [    Y_BITS-1:0] o_top,
    output logic     [ZSLOT_BITS-1:0] o_zslot,
    output logic     [  DIM_BITS-1:0] o_width,
    output logic     [  DIM_BITS-1:0] o_height,
    output logic     [  ROW_BITS-1:0] o_base,
    output rev_win_t [           1:0] o_win
);

  localparam int CREDIT_BITS = $clog2(REV_FIFO_DEPTH + 1);
  localparam int SETUP_BITS = $clog2(PROJ_ROW_SETUP + 1);
  localparam int CSETUP_BITS = $clog2(PROJ_CELL_SETUP + 1);
  localparam int REL_BITS = DIM_BITS + 1;
  localparam int HDR_STEPS = 6;
  localparam int EYE = INDEX / 2;
  localparam int SEED_GAP = 2;  // announcement to the row's first seed

  typedef enum logic [1:0] {
    ST_IDLE,
    ST_RUN,
    ST_DRAIN
  } state_e;

  state_e                   state_r;
  logic   [   SEQ_BITS-1:0] frame_r;
  logic   [   DIM_BITS-1:0] width_r;
  logic   [   DIM_BITS-1:0] height_r;
  logic   [   DIM_BITS-1:0] last_x_r;
  logic   [   DIM_BITS-1:0] last_y_r;
  logic   [   DIM_BITS-1:0] out_rows_r;
  logic   [     Y_BITS-1:0] y_r;
  logic   [     X_BITS-1:0] x_r;
  logic                     cell_first_r;
  logic                     row_first_r;
  logic   [ SETUP_BITS-1:0] setup_r;
  logic   [CREDIT_BITS-1:0] credit_r;

  // ==========================================================================
  // Frame start
  // ==========================================================================
  // The bank bit of frame_r has kept copies, one for the job check and one
  // for each job field, to keep its load within the limit. While a frame
  // runs they hold the bank of the next frame, which is the bank of frame_r
  // by the time start can be asserted.
  localparam int START_SELECTS = 8;

  (* keep *)logic [START_SELECTS-1:0] start_bank_r;
  logic                     start;
  logic [     DIM_BITS-1:0] start_width;
  logic [     DIM_BITS-1:0] start_height;
  logic [     DIM_BITS-1:0] start_out_width;
  logic [     DIM_BITS-1:0] start_out_height;
  logic [STRIP_LOG2_BITS-1:0] start_strip_log2;
  logic [ STRIP_IDX_BITS-1:0] start_strips;
  logic [ STRIP_RUN_BITS-1:0] start_strip_base;

  assign start_width = i_bank[start_bank_r[1]].job.width;
  assign start_height = i_bank[start_bank_r[2]].job.height;
  assign start_out_width = i_bank[start_bank_r[3]].job.out_width;
  assign start_out_height = i_bank[start_bank_r[4]].job.out_height;
  assign start_strip_log2 = i_bank[start_bank_r[5]].job.strip_log2;
  assign start_strips = i_bank[start_bank_r[6]].job.strips;
  assign start_strip_base = i_bank[start_bank_r[7]].strip_base;
  assign start            = (state_r == ST_IDLE) && i_bank[start_bank_r[0]].valid
                            && (i_bank[start_bank_r[0]].job.seq == frame_r);

  // ==========================================================================
  // Held rows and releases
  // ==========================================================================
  logic                      push;
  logic                      push_ready;
  logic [      DIM_BITS-1:0] push_row;
  logic [        Y_BITS-1:0] push_lo;
  logic [        Y_BITS-1:0] rel_prev;
  logic                      ptr_end;
  logic [      DIM_BITS-1:0] ptr;
  logic [    ZSLOT_BITS-1:0] ptr_zslot;
  logic [ TEX_SLOT_BITS-1:0] ptr_lslot;
  logic [TEX_CSLOT_BITS-1:0] ptr_cslot;
  logic [      ROW_BITS-1:0] base;
  logic [     CROW_BITS-1:0] cbase;
  logic                      retired;

  fdb_rev_rel u_rel (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_start     (start),
      .i_height    (start_height),
      .i_out_height(start_out_height),
      .i_push      (push),
      .i_push_row  (push_row),
      .i_push_lo   (push_lo),
      .o_push_ready(push_ready),
      .o_rel_prev  (rel_prev),
      .i_ptr_end   (ptr_end),
      .i_row_done  (i_row_done),
      .o_ptr       (ptr),
      .o_zslot     (ptr_zslot),
      .o_lslot     (ptr_lslot),
      .o_cslot     (ptr_cslot),
      .o_base      (base),
      .o_cbase     (cbase),
      .o_retired   (retired),
      .o_zr_release(o_zr_release),
      .o_tex_need  (o_tex_need)
  );

  // ==========================================================================
  // Rows complete in the ring and the texture band
  // ==========================================================================
  // Rows through min(H-1, top+BAND+1) and CbCr rows through
  // min(H/2-1, floor((top+BAND+1)/2) + 1), relative to the frame.
  function automatic logic [DIM_BITS-1:0] luma_last(input logic [REL_BITS-1:0] row,
                                                    input logic [DIM_BITS-1:0] height);
    logic [REL_BITS-1:0] reach;
    reach = row + REL_BITS'(BAND + 1);
    return (reach < REL_BITS'(height - 1'b1)) ? reach[DIM_BITS-1:0] : height - 1'b1;
  endfunction

  function automatic logic [DIM_BITS-1:0] chroma_last(input logic [REL_BITS-1:0] row,
                                                      input logic [DIM_BITS-1:0] height);
    logic [REL_BITS-1:0] reach;
    logic [REL_BITS-1:0] limit;
    reach = ((row + REL_BITS'(BAND + 1)) >> 1) + 1'b1;
    limit = REL_BITS'(height >> 1) - 1'b1;
    return (reach < limit) ? reach[DIM_BITS-1:0] : limit[DIM_BITS-1:0];
  endfunction

  // Rows complete, relative to the frame, none while the count is behind it
  function automatic logic [DIM_BITS-1:0] avail(input logic [ROW_BITS-1:0] diff);
    if (diff[ROW_BITS-1]) begin
      return '0;
    end
    return DIM_BITS'(diff[ROW_BITS-2:0]);
  endfunction

  logic [ ROW_BITS-1:0] zr_rows_r;
  logic [ DIM_BITS-1:0] zr_cols_r;
  logic [ DIM_BITS-1:0] zcols_r;
  logic [ ROW_BITS-1:0] tex_rows_r;
  logic [CROW_BITS-1:0] tex_crows_r;
  logic [ DIM_BITS-1:0] zavail_r;
  logic                 zbehind_r;
  logic [ DIM_BITS-1:0] lavail_r;
  logic [ DIM_BITS-1:0] cavail_r;
  logic [ ROW_BITS-1:0] zdiff;
  logic [ ROW_BITS-1:0] ldiff;
  logic [CROW_BITS-1:0] cdiff;

  fdb_add #(
      .WIDTH(ROW_BITS)
  ) u_add_zdiff (
      .i_a  (zr_rows_r),
      .i_b  (~base),
      .i_cin(1'b1),
      .o_sum(zdiff)
  );

  fdb_add #(
      .WIDTH(ROW_BITS)
  ) u_add_ldiff (
      .i_a  (tex_rows_r),
      .i_b  (~base),
      .i_cin(1'b1),
      .o_sum(ldiff)
  );

  fdb_add #(
      .WIDTH(CROW_BITS)
  ) u_add_cdiff (
      .i_a  (tex_crows_r),
      .i_b  (~cbase),
      .i_cin(1'b1),
      .o_sum(cdiff)
  );

  // The counts are registered before the subtract to take the port delay off
  // it. They only grow, so the older view can only hold a row back.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      zr_rows_r   <= '0;
      zr_cols_r   <= '0;
      zcols_r     <= '0;
      tex_rows_r  <= '0;
      tex_crows_r <= '0;
      zavail_r    <= '0;
      zbehind_r   <= 1'b1;
      lavail_r    <= '0;
      cavail_r    <= '0;
    end else begin
      zr_rows_r   <= i_zr_rows;
      zr_cols_r   <= i_zr_cols;
      zcols_r     <= zr_cols_r;
      tex_rows_r  <= i_tex_rows;
      tex_crows_r <= i_tex_crows;
      zavail_r    <= avail(zdiff);
      zbehind_r   <= zdiff[ROW_BITS-1];
      lavail_r    <= avail(ldiff);
      cavail_r    <= avail(ROW_BITS'($signed(cdiff)));
    end
  end

  // ==========================================================================
  // Row headers
  // ==========================================================================
  // A header is taken once the row before it has started. Its steps run
  // while the row before is walked: held range, window, strips, then
  // admission. The row is announced to the evaluator, which reloads its maps
  // there, only once the seed job of the last cell before it has ended and
  // the slots of the row's strips hold their reverse maps.
  logic                       hdr_valid_r;
  logic     [  HDR_STEPS-1:0] hdr_step_r;
  logic     [   DIM_BITS-1:0] hdr_count_r;
  logic     [   DIM_BITS-1:0] hdr_row_r;
  mrange_t                    hdr_range_r;
  logic     [     Y_BITS-1:0] hdr_lo_r;
  logic     [     Y_BITS-1:0] hdr_top_r;
  logic     [   DIM_BITS-1:0] hdr_lneed_r;
  logic     [   DIM_BITS-1:0] hdr_cneed_r;
  win_off_t                   hdr_lhi_r;
  win_off_t                   hdr_clo_r;
  win_off_t                   hdr_chi_r;
  logic                       hdr_ok_r;
  logic                       hdr_take;
  logic                       seed_take;
  logic                       announce_pend_r;
  logic                       announce;
  logic                       hdr_open;
  logic                       seed_open;
  logic                       row_seed_r;
  logic                       pend_valid_r;
  mseed_t                     pend_r;
  logic     [CSETUP_BITS-1:0] cell_setup_r;
  logic                       take;
  logic                       row_first;

  logic     [     Y_BITS-1:0] lo_next;
  logic     [     Y_BITS-1:0] top_reach;
  win_off_t                   lo_s;
  win_off_t                   top_s;

  // ==========================================================================
  // Strips of the held rows' window
  // ==========================================================================
  // The strips of rows lo - BAND - 1 to top + BAND + 1, clamped to the frame,
  // are one strip or two consecutive ones, so they differ in tag. Each tag
  // names the running strip of that parity, and both name the same strip
  // when the window meets only one.
  logic [STRIP_LOG2_BITS-1:0]           strip_log2_r;
  logic [ STRIP_IDX_BITS-1:0]           strips_r;
  logic [ STRIP_RUN_BITS-1:0]           strip_base_r;
  logic                                 strip_need_r;
  logic [         Y_BITS-1:0]           strip_first_r;
  logic [         Y_BITS-1:0]           strip_last_r;
  logic [ STRIP_IDX_BITS-1:0]           strip_lo_r;
  logic [ STRIP_IDX_BITS-1:0]           strip_hi_r;
  logic [                1:0][STRIP_RUN_BITS-1:0] strip_run_r;
  logic [                1:0]           strip_tags_r;
  logic                                 strips_ok_r;

  function automatic logic slot_ready(input logic [STRIP_RUN_BITS-1:0] run);
    return i_strip[run[STRIP_SLOT_BITS-1:0]].rev_valid[EYE] && (i_strip[run[STRIP_SLOT_BITS-1:0]].run == run);
  endfunction

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      strip_log2_r <= '0;
      strips_r     <= '0;
      strip_base_r <= '0;
    end else if (start) begin
      strip_log2_r <= start_strip_log2;
      strips_r     <= start_strips;
      strip_base_r <= start_strip_base;
    end
  end

  assign hdr_open = (state_r == ST_RUN) && !hdr_valid_r && (hdr_count_r != out_rows_r)
                    && push_ready;
  assign seed_open = (state_r == ST_RUN) && !pend_valid_r
                     && (!row_seed_r || (!announce_pend_r && (setup_r >= SETUP_BITS'(SEED_GAP))));
  assign o_seed_ready = i_rst_n && (i_seed.head ? hdr_open : seed_open);
  assign hdr_take = i_seed_valid && o_seed_ready && i_seed.head;
  assign seed_take = i_seed_valid && o_seed_ready && !i_seed.head;

  assign lo_next = (hdr_range_r.y_lo > rel_prev) ? hdr_range_r.y_lo : rel_prev;
  assign top_reach = hdr_lo_r + Y_BITS'(ZROWS - 1);
  assign lo_s = win_off_t'(hdr_lo_r);
  assign top_s = win_off_t'(hdr_top_r);

  // The CbCr window floor((lo-BAND-1)/2) .. floor((top+BAND+1)/2) + 1 is
  // kept as offsets from CbCr row floor(lo/2).
  always_ff @(posedge i_clk) begin
    if (hdr_take) begin
      hdr_range_r <= i_seed.range;
      hdr_row_r   <= hdr_count_r;
    end
    if (hdr_step_r[0]) begin
      hdr_lo_r <= lo_next;
    end
    if (hdr_step_r[1]) begin
      hdr_top_r <= ((hdr_range_r.y_hi < top_reach) || (top_reach < hdr_lo_r))
                   ? hdr_range_r.y_hi : top_reach;
    end
    if (hdr_step_r[2]) begin
      strip_need_r <= hdr_range_r.lit && (hdr_top_r >= hdr_lo_r);
      strip_first_r <= window_first(hdr_lo_r);
      strip_last_r  <= window_last(hdr_top_r, height_r);
      hdr_lneed_r <= luma_last(REL_BITS'(hdr_top_r), height_r);
      hdr_cneed_r <= chroma_last(REL_BITS'(hdr_top_r), height_r);
      hdr_lhi_r   <= top_s - lo_s + win_off_t'(BAND + 1);
      hdr_clo_r   <= ((lo_s - win_off_t'(BAND + 1)) >>> 1) - (lo_s >>> 1);
      hdr_chi_r   <= ((top_s + win_off_t'(BAND + 1)) >>> 1) + win_off_t'(1) - (lo_s >>> 1);
    end
  end

  always_ff @(posedge i_clk) begin
    if (hdr_step_r[3]) begin
      strip_lo_r <= window_strip(strip_first_r, strip_log2_r, strips_r);
      strip_hi_r <= window_strip(strip_last_r, strip_log2_r, strips_r);
    end
    if (hdr_step_r[4]) begin
      for (int tag = 0; tag < 2; tag++) begin
        strip_run_r[tag] <= strip_base_r + STRIP_RUN_BITS'(
            (strip_lo_r[0] == tag[0]) ? strip_lo_r : strip_hi_r);
        strip_tags_r[tag] <= (strip_lo_r[0] == tag[0]) || (strip_hi_r[0] == tag[0]);
      end
    end
  end

  // A slot is ready for the row when it holds the reverse maps of the strip.
  // The test runs every cycle, because the generator fills slots at any time.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      strips_ok_r <= 1'b0;
    end else begin
      strips_ok_r <= !strip_need_r || (slot_ready(strip_run_r[0]) && slot_ready(strip_run_r[1]));
    end
  end

  assign push     = hdr_step_r[1] && hdr_range_r.lit;
  assign push_row = hdr_row_r;
  assign push_lo  = hdr_lo_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      hdr_valid_r <= 1'b0;
      hdr_step_r  <= '0;
      announce_pend_r <= 1'b0;
      hdr_count_r <= '0;
      hdr_ok_r    <= 1'b0;
    end else begin
      hdr_step_r <= {hdr_step_r[HDR_STEPS-2:0], hdr_take};
      if (hdr_take) begin
        announce_pend_r <= 1'b1;
      end else if (announce) begin
        announce_pend_r <= 1'b0;
      end
      if (start) begin
        hdr_count_r <= '0;
      end else if (hdr_take) begin
        hdr_count_r <= hdr_count_r + 1'b1;
      end
      if (hdr_take) begin
        hdr_valid_r <= 1'b1;
      end else if (take && row_first) begin
        hdr_valid_r <= 1'b0;
      end

      // Admission
      if (!hdr_valid_r || (hdr_step_r != '0)) begin
        hdr_ok_r <= 1'b0;
      end else begin
        hdr_ok_r <= !hdr_range_r.lit
                    || ((ptr == DIM_BITS'(hdr_lo_r)) && (zavail_r >= DIM_BITS'(hdr_top_r))
                        && (lavail_r > hdr_lneed_r) && (cavail_r > hdr_cneed_r));
      end
    end
  end

  // ==========================================================================
  // Cell seeds
  // ==========================================================================
  // A seed is held from its take to its cell's first pixel and goes to the
  // evaluator in the cycle it is taken, so the cell before it has already
  // entered. The first seed of a row waits a little after the announcement,
  // so the evaluator holds the announced map before the seed products start.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pend_valid_r <= 1'b0;
      row_seed_r   <= 1'b0;
      cell_setup_r <= '0;
    end else begin
      if (seed_take) begin
        pend_valid_r <= 1'b1;
      end else if (take && cell_first_r) begin
        pend_valid_r <= 1'b0;
      end

      if (hdr_take) begin
        row_seed_r <= 1'b1;
      end else if (seed_take) begin
        row_seed_r <= 1'b0;
      end

      if (seed_take) begin
        cell_setup_r <= CSETUP_BITS'(1);
      end else if (cell_setup_r < CSETUP_BITS'(PROJ_CELL_SETUP)) begin
        cell_setup_r <= cell_setup_r + 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (seed_take) begin
      pend_r <= i_seed.seed;
    end
  end

  // ==========================================================================
  // Cell reach into the row being written
  // ==========================================================================
  // A row is admitted while its last held row may still be written. A cell
  // that reaches that row starts only once the ring holds every column that
  // the cell can read there. Because p is linear along the cell, the cell's
  // first and last pixels bound the rows and columns it reads. The bound is
  // formed in the cycles after the seed's take, well inside the cell setup.
  localparam int REACH_BITS = MPOS_BITS + CELL_LOG2 + 1;
  localparam int PIXEL_BITS = REACH_BITS - MESH_FRAC;

  typedef logic signed [REACH_BITS-1:0] reach_t;
  typedef logic signed [PIXEL_BITS-1:0] pixel_t;

  function automatic pixel_t round_pixel(input reach_t value);
    reach_t half;
    half = reach_t'(1) <<< (MESH_FRAC - 1);
    return pixel_t'((value + half) >>> MESH_FRAC);
  endfunction

  // The span is subtracted in two halves over two cycles, the upper half
  // with the borrow of the lower one, which the cell setup leaves time for.
  localparam int SPAN_LOW_BITS = REACH_BITS / 2;
  localparam int SPAN_HIGH_BITS = REACH_BITS - SPAN_LOW_BITS;

  typedef logic [SPAN_LOW_BITS:0] span_low_t;
  typedef logic [SPAN_HIGH_BITS-1:0] span_high_t;

  function automatic span_low_t span_low(input reach_t step);
    return {1'b0, SPAN_LOW_BITS'(step <<< CELL_LOG2)} - {1'b0, SPAN_LOW_BITS'(step)};
  endfunction

  function automatic reach_t span_join(input reach_t step, input span_low_t low);
    return {
      span_high_t'((step <<< CELL_LOG2) >>> SPAN_LOW_BITS) - span_high_t'(step >>> SPAN_LOW_BITS)
          - span_high_t'(low[SPAN_LOW_BITS]),
      low[SPAN_LOW_BITS-1:0]
    };
  endfunction

  span_low_t span_x_low_r;
  span_low_t span_y_low_r;
  reach_t span_x_r;
  reach_t span_y_r;
  reach_t far_x_r;
  reach_t far_y_r;
  pixel_t near_col_r;
  pixel_t near_row_r;
  pixel_t far_col_r;
  pixel_t far_row_r;
  pixel_t reach_col_r;
  pixel_t reach_row_r;
  logic   ring_ok;
  logic   lit_now;
  logic   [Y_BITS-1:0] top_now;

  always_ff @(posedge i_clk) begin
    span_x_low_r <= span_low(reach_t'(pend_r.dx));
    span_y_low_r <= span_low(reach_t'(pend_r.dy));
    span_x_r     <= span_join(reach_t'(pend_r.dx), span_x_low_r);
    span_y_r     <= span_join(reach_t'(pend_r.dy), span_y_low_r);
    far_x_r     <= reach_t'(pend_r.x) + span_x_r;
    far_y_r     <= reach_t'(pend_r.y) + span_y_r;
    near_col_r  <= round_pixel(reach_t'(pend_r.x));
    near_row_r  <= round_pixel(reach_t'(pend_r.y));
    far_col_r   <= round_pixel(far_x_r);
    far_row_r   <= round_pixel(far_y_r);
    reach_col_r <= (far_col_r > near_col_r) ? far_col_r : near_col_r;
    reach_row_r <= (far_row_r > near_row_r) ? far_row_r : near_row_r;
  end


  // ==========================================================================
  // Pixel walk
  // ==========================================================================
  logic row_go;
  logic cell_go;
  logic row_last;
  logic frame_last;

  // The first pixels of a row and of a cell are kept in registers beside
  // x_r, because they select the whole pixel stage.
  assign row_first = row_first_r;
  assign announce = announce_pend_r && (hdr_step_r == '0) && strips_ok_r
                    && (cell_setup_r >= CSETUP_BITS'(PROJ_CELL_SETUP));
  assign row_go = hdr_valid_r && hdr_ok_r && !announce_pend_r
                  && (setup_r >= SETUP_BITS'(PROJ_ROW_SETUP));
  assign cell_go = pend_valid_r && (cell_setup_r >= CSETUP_BITS'(PROJ_CELL_SETUP));
  assign take = (state_r == ST_RUN) && (credit_r != '0) && (!row_first || row_go)
                && (!cell_first_r || (cell_go && ring_ok));
  assign row_last = (DIM_BITS'(x_r) == last_x_r);
  assign frame_last = row_last && (DIM_BITS'(y_r) == last_y_r);
  assign ptr_end = take && row_first && (DIM_BITS'(y_r) == last_y_r);


  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r    <= ST_IDLE;
      frame_r    <= '0;
      width_r    <= '0;
      height_r   <= '0;
      last_x_r   <= '0;
      last_y_r   <= '0;
      out_rows_r <= '0;
      y_r          <= '0;
      x_r          <= '0;
      cell_first_r <= 1'b1;
      row_first_r  <= 1'b1;
      setup_r      <= '0;
    end else begin
      if (announce) begin
        setup_r <= '0;
      end else if (setup_r < SETUP_BITS'(PROJ_ROW_SETUP)) begin
        setup_r <= setup_r + 1'b1;
      end

      if (start) begin
        state_r    <= ST_RUN;
        width_r    <= start_width;
        height_r   <= start_height;
        last_x_r   <= start_out_width - 1'b1;
        last_y_r   <= start_out_height - 1'b1;
        out_rows_r <= start_out_height;
        y_r          <= '0;
        x_r          <= '0;
        cell_first_r <= 1'b1;
        row_first_r  <= 1'b1;
      end

      if (take) begin
        x_r          <= x_r + 1'b1;
        cell_first_r <= (x_r[CELL_LOG2-1:0] == '1);
        row_first_r  <= 1'b0;
        if (row_last) begin
          x_r          <= '0;
          cell_first_r <= 1'b1;
          row_first_r  <= 1'b1;
          y_r          <= y_r + 1'b1;
        end
        if (frame_last) begin
          state_r <= ST_DRAIN;
        end
      end

      if ((state_r == ST_DRAIN) && retired) begin
        state_r <= ST_IDLE;
        frame_r <= frame_r + 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      start_bank_r <= '0;
    end else if (state_r != ST_IDLE) begin
      start_bank_r <= {START_SELECTS{~frame_r[0]}};
    end
  end

  // ==========================================================================
  // Row being walked
  // ==========================================================================
  // The row's range and ring slot are taken from the header at its first
  // pixel. The texture window goes into the table entry of the row's parity,
  // which the address stage reads well within one row time. The entry is
  // written a cycle after the take from a copy made every cycle, so the late
  // take drives one register and not the whole table.
  logic                      cur_lit_r;
  logic     [    Y_BITS-1:0] cur_lo_r;
  logic     [    Y_BITS-1:0] cur_top_r;
  logic     [ZSLOT_BITS-1:0] cur_zslot_r;
  rev_win_t                  win_next_r;
  logic                      win_write_r;
  logic                      win_side_r;
  rev_win_t [           1:0] win_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      win_write_r <= 1'b0;
    end else begin
      win_write_r <= take && row_first;
    end
  end

  always_ff @(posedge i_clk) begin
    win_side_r <= y_r[0];
    win_next_r <= '{
        lo: hdr_lo_r,
        lslot: ptr_lslot,
        cslot: ptr_cslot,
        lhi: hdr_lhi_r,
        clo: hdr_clo_r,
        chi: hdr_chi_r,
        run: strip_run_r,
        tags: strip_tags_r
    };
    if (win_write_r) begin
      win_r[win_side_r] <= win_next_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (take && row_first) begin
      cur_lit_r <= hdr_range_r.lit;
      cur_lo_r <= hdr_lo_r;
      cur_top_r <= hdr_top_r;
      cur_zslot_r <= ptr_zslot;
    end
  end

  assign o_take       = take;
  assign o_x          = x_r;
  assign o_cell_first = cell_first_r;
  assign o_seed       = pend_r;
  assign o_seed_send  = seed_take;
  assign o_lit        = row_first ? hdr_range_r.lit : cur_lit_r;
  assign o_lo         = row_first ? hdr_lo_r : cur_lo_r;
  assign o_top        = row_first ? hdr_top_r : cur_top_r;
  assign o_zslot      = row_first ? ptr_zslot : cur_zslot_r;
  assign o_width      = width_r;
  assign o_height     = height_r;
  assign o_base       = base;
  assign o_win        = win_r;

  // Cells that reach the row being written wait for its columns. The column
  // count belongs to that row only while the ring has reached the frame,
  // because it may still be writing rows of the frame before, which the warper
  // released without reading.
  //
  // The test is formed for the header row and for the current row, and the
  // first-pixel flag selects one late.
  (* keep *)logic ring_ok_first;
  (* keep *)logic ring_ok_cur;
  logic cols_ok;

  assign lit_now = row_first ? hdr_range_r.lit : cur_lit_r;
  assign top_now = row_first ? hdr_top_r : cur_top_r;
  assign cols_ok = !zbehind_r && (reach_col_r < pixel_t'({1'b0, zcols_r}));
  assign ring_ok_first = !hdr_range_r.lit || (zavail_r > DIM_BITS'(hdr_top_r))
                         || (reach_row_r < pixel_t'({1'b0, hdr_top_r})) || cols_ok;
  assign ring_ok_cur = !cur_lit_r || (zavail_r > DIM_BITS'(cur_top_r))
                       || (reach_row_r < pixel_t'({1'b0, cur_top_r})) || cols_ok;
  assign ring_ok = row_first ? ring_ok_first : ring_ok_cur;

  always_comb begin
    o_tag            = '0;
    o_tag.sel        = frame_r[0];
    o_tag.row_last   = row_last;
    o_tag.frame_last = frame_last;
  end

  // ==========================================================================
  // Credits for the output FIFO
  // ==========================================================================
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      credit_r <= CREDIT_BITS'(REV_FIFO_DEPTH);
    end else begin
      credit_r <= credit_r - CREDIT_BITS'(take) + CREDIT_BITS'(i_pop);
    end
  end

  // ==========================================================================
  // Evaluator row announcement
  // ==========================================================================
  // The announcement leaves from its own register, because it enables every
  // row register of the evaluator, and the setup count starts at zero to
  // cover the extra cycle. Each half of a map entry is selected by its own
  // kept copy of the slot, because the evaluator registers the maps every
  // cycle and a single select would drive all 864 bits of a map.
  localparam int MAP_ENTRIES = 9;
  localparam int MAP_HALF = MAP_BITS / 2;
  localparam int MAP_SELECTS = 4 * MAP_ENTRIES;

  logic                   row_valid_r;
  logic [     Y_BITS-1:0] row_y_r;

  (* keep *)logic [1:0][MAP_SELECTS-1:0][STRIP_SLOT_BITS-1:0] map_slot_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      row_valid_r <= 1'b0;
    end else begin
      row_valid_r <= announce;
    end
  end

  always_ff @(posedge i_clk) begin
    if (announce) begin
      row_y_r <= Y_BITS'(hdr_row_r);
    end
    for (int tag = 0; tag < 2; tag++) begin
      map_slot_r[tag] <= {MAP_SELECTS{strip_run_r[tag][STRIP_SLOT_BITS-1:0]}};
    end
  end

  always_comb begin
    for (int tag = 0; tag < 2; tag++) begin
      for (int entry = 0; entry < MAP_ENTRIES; entry++) begin
        for (int half = 0; half < 2; half++) begin
          o_map[tag].h0[entry][half*MAP_HALF+:MAP_HALF] =
              i_strip[map_slot_r[tag][2*entry+half]].rev[EYE].h0[entry][half*MAP_HALF+:MAP_HALF];
          o_map[tag].h1[entry][half*MAP_HALF+:MAP_HALF] =
              i_strip[map_slot_r[tag][2*MAP_ENTRIES+2*entry+half]].rev[EYE].h1[entry][half*MAP_HALF+:MAP_HALF];
        end
      end
    end
  end

  assign o_row_valid = row_valid_r;
  assign o_row_y     = row_y_r;

  // ==========================================================================
  // Assertions
  // ==========================================================================
`ifndef SYNTHESIS
  localparam int CELLS_BITS = X_BITS - CELL_LOG2 + 1;

  logic [CELLS_BITS-1:0] row_seeds_r;
  logic                  hdr_seen_r;

  // Items of a row: one header, then OUT_W / CELL seeds
  logic [CELLS_BITS-1:0] row_cells_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      row_seeds_r <= '0;
      row_cells_r <= '0;
      hdr_seen_r  <= 1'b0;
    end else if (hdr_take) begin
      row_seeds_r <= '0;
      row_cells_r <= CELLS_BITS'((last_x_r + 1'b1) >> CELL_LOG2);
      hdr_seen_r  <= 1'b1;
    end else if (seed_take) begin
      row_seeds_r <= row_seeds_r + 1'b1;
    end
  end

  initial begin
    assert (PROJ_ROW_SETUP >= 2)
    else $error("row setup must cover the refresh of the row counts");
    assert (BAND % 2 == 0)
    else $error("BAND must be even");
    assert ((PROJ_CELL_SETUP + 1 <= CELL) && (2 * PROJ_CELL_SETUP + SEED_GAP + 2 <= 2 * CELL))
    else $error("seed setup too long for one pixel a clock");
    assert (PROJ_ROW_SETUP <= SEED_GAP + PROJ_CELL_SETUP)
    else $error("row setup longer than the seed setup");
    assert (ROW_BITS - 1 <= DIM_BITS)
    else $error("running row distance wider than a frame row");
  end

  a_item_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (i_seed_valid && !o_seed_ready) |=> i_seed_valid)
  else $error("rev %0d: mesh item valid dropped before the transfer", INDEX);
  a_item_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (i_seed_valid && !o_seed_ready) |=> $stable(
      i_seed
  ))
  else $error("rev %0d: mesh item changed before the transfer", INDEX);
  a_item_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (i_seed_valid && o_seed_ready) |-> (i_seed.head ? (!hdr_seen_r || (row_seeds_r == row_cells_r))
                                                    : (hdr_seen_r && (row_seeds_r < row_cells_r))))
  else $error("rev %0d: mesh items out of order", INDEX);
  a_seed_cell :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (take && (x_r[CELL_LOG2-1:0] == '0)) |-> pend_valid_r
                                             && (cell_setup_r >= CSETUP_BITS'(PROJ_CELL_SETUP)))
  else $error("rev %0d: cell entered before its seed setup", INDEX);
  a_row_admitted :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (take && row_first && hdr_range_r.lit) |-> (ptr == DIM_BITS'(hdr_lo_r))
                                               && (zavail_r >= DIM_BITS'(hdr_top_r)))
  else $error("rev %0d: row walked before its rows are held", INDEX);
  a_cell_columns :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (take && (x_r[CELL_LOG2-1:0] == '0) && lit_now && (zavail_r == DIM_BITS'(top_now))
     && (reach_row_r >= pixel_t'({1'b0, top_now}))) |-> !zbehind_r
                                                     && (reach_col_r < pixel_t'({1'b0, zcols_r})))
  else $error("rev %0d: cell entered before the columns it reads were written", INDEX);
  a_cell_span :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (take && cell_first_r) |-> (span_x_r == (reach_t'(pend_r.dx) <<< CELL_LOG2) - reach_t'(pend_r.dx))
                               && (span_y_r == (reach_t'(pend_r.dy) <<< CELL_LOG2) - reach_t'(pend_r.dy)))
  else $error("rev %0d: cell span not settled at the cell's first pixel", INDEX);
  a_first_flags :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (cell_first_r == (x_r[CELL_LOG2-1:0] == '0)) && (row_first_r == (x_r == '0)))
  else $error("rev %0d: first-pixel flags differ from the pixel count", INDEX);
  a_credit_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) int'(credit_r) <= REV_FIFO_DEPTH)
  else $error("credit count out of range");
  a_frame_size :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    start |-> ((start_width >= DIM_BITS'(WORD_PIX))
               && (start_width <= DIM_BITS'(MAX_WIDTH))
               && (start_height >= DIM_BITS'(2)) && !start_height[0]
               && (start_out_width >= DIM_BITS'(2 * CELL)) && (start_out_width <= start_width)
               && (start_out_width[CELL_LOG2:0] == '0)
               && (start_out_height >= DIM_BITS'(2)) && (start_out_height <= start_height)
               && !start_out_height[0]))
  else $error("frame size outside the supported range");
  a_row_in_frame :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    hdr_take |-> (state_r == ST_RUN) && (hdr_count_r < out_rows_r))
  else $error("rev %0d: row announced past the last row of the frame", INDEX);
  a_start_bank :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (state_r == ST_IDLE) |-> (start_bank_r == {START_SELECTS{frame_r[0]}}))
  else $error("rev %0d: frame start bank copy differs from the frame", INDEX);
  a_map_slot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    row_valid_r |-> (map_slot_r[0] == {MAP_SELECTS{strip_run_r[0][STRIP_SLOT_BITS-1:0]}})
                    && (map_slot_r[1] == {MAP_SELECTS{strip_run_r[1][STRIP_SLOT_BITS-1:0]}}))
  else $error("rev %0d: map slot changed before the evaluator took the row", INDEX);
  a_strip_pair :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (announce_pend_r && (hdr_step_r == '0) && strip_need_r) |->
      (strip_hi_r >= strip_lo_r) && (strip_hi_r - strip_lo_r <= 1) && (strip_hi_r < strips_r))
  else $error("rev %0d: window of row %0d meets strips %0d to %0d, not one or two consecutive",
              INDEX, hdr_row_r, strip_lo_r, strip_hi_r);
  a_strip_wait :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (announce && strip_need_r) |-> slot_ready(strip_run_r[0]) && slot_ready(strip_run_r[1]))
  else $error("rev %0d: row %0d announced before its strips were formed", INDEX, hdr_row_r);
  // The maps are read from the slots after the announcement, while the
  // texture need still lies at or below the window's first row.
  logic [ROW_BITS-1:0] map_need_rel;

  assign map_need_rel = o_tex_need.lrow - base;

  a_map_need :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (announce && strip_need_r) |-> !map_need_rel[ROW_BITS-1]
                                   && (DIM_BITS'(map_need_rel) <= DIM_BITS'(strip_first_r)))
  else $error("rev %0d: texture need %0d past row %0d whose strip the row's maps come from", INDEX,
              map_need_rel, strip_first_r);
  a_announce_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    hdr_take |-> !announce_pend_r)
  else $error("rev %0d: header taken before the row before it was announced", INDEX);
  a_setup :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (take && row_first) |-> (setup_r >= SETUP_BITS'(PROJ_ROW_SETUP)))
  else $error("row entered before its setup time");
  a_header_row :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (take && row_first) |-> (hdr_row_r == DIM_BITS'(y_r)))
  else $error("rev %0d: row walked with the header of another row", INDEX);

  // The base steps at the end of a frame, so the counts can lag it by two
  // frames. They lead it by at most the frame and the ring.
  a_zdiff_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (int'($signed(zdiff)) >= -2 * MAX_HEIGHT) && (int'($signed(zdiff)) <= MAX_HEIGHT + ZROWS))
  else $error("rev %0d: ring rows %0d too far from base %0d", INDEX, zr_rows_r, base);
  a_ldiff_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (int'($signed(ldiff)) >= -2 * MAX_HEIGHT) && (int'($signed(ldiff)) <= MAX_HEIGHT + TEX_ROWS))
  else $error("rev %0d: luma rows %0d too far from base %0d", INDEX, tex_rows_r, base);
  a_cdiff_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (int'($signed(cdiff)) >= -MAX_HEIGHT) && (int'($signed(cdiff)) <= MAX_HEIGHT / 2 + TEX_CROWS))
  else $error("rev %0d: CbCr rows %0d too far from base %0d", INDEX, tex_crows_r, cbase);
`endif

endmodule
