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

    input bank_t [1:0] i_bank,

    input  logic  i_med_valid,
    output logic  o_med_ready,
    input  code_t i_med_code,

    input logic [ROW_BITS-1:0] i_tex_rows,
    input logic [ROW_BITS-1:0] i_tex_crows,

    input logic i_pop,

    output logic                  o_row_valid,
    output logic     [Y_BITS-1:0] o_row_y,
    output map_t                  o_map,
    output logic                  o_valid,
    output logic     [X_BITS-1:0] o_x,
    output code_t                 o_code,
    output rev_tag_t              o_tag
);

  localparam int CREDIT_BITS = $clog2(REV_FIFO_DEPTH + 1);
  localparam int SETUP_BITS = $clog2(PROJ_ROW_SETUP + 1);
  localparam int REL_BITS = DIM_BITS + 1;

  typedef enum logic {
    ST_IDLE,
    ST_RUN
  } state_e;

  state_e                      state_r;
  logic   [      SEQ_BITS-1:0] frame_r;
  logic   [      DIM_BITS-1:0] height_r;
  logic   [      DIM_BITS-1:0] last_x_r;
  logic   [      DIM_BITS-1:0] last_t_r;
  logic   [      ROW_BITS-1:0] lbase_r;
  logic   [      ROW_BITS-1:0] cbase_r;
  logic   [        Y_BITS-1:0] t_r;
  logic   [        X_BITS-1:0] x_r;
  logic   [ TEX_SLOT_BITS-1:0] lslot_r;
  logic   [TEX_CSLOT_BITS-1:0] cslot_r;
  logic                        cur_ann_r;
  logic                        next_ann_r;
  logic   [    SETUP_BITS-1:0] setup_r;
  logic   [      DIM_BITS-1:0] lrel_r;
  logic   [      DIM_BITS-1:0] crel_r;
  logic   [      ROW_BITS-1:0] tex_rows_r;
  logic   [      ROW_BITS-1:0] tex_crows_r;
  logic   [      DIM_BITS-1:0] lavail_r;
  logic   [      DIM_BITS-1:0] cavail_r;
  logic   [   CREDIT_BITS-1:0] credit_r;

  // ==========================================================================
  // Frame start
  // ==========================================================================
  // The bank bit of frame_r has kept copies, one for the job check and one
  // for each job field, to keep its load within the limit. While a frame
  // runs they hold the bank of the next frame, which is the bank of frame_r
  // by the time start can be asserted. They are loaded in ST_RUN rather than
  // at the frame end to keep them off the take path.
  localparam int START_SELECTS = 3;

  (* keep *)logic [START_SELECTS-1:0] start_bank_r;
  logic                     start;
  logic [     DIM_BITS-1:0] start_width;
  logic [     DIM_BITS-1:0] start_height;

  assign start_width = i_bank[start_bank_r[1]].job.width;
  assign start_height = i_bank[start_bank_r[2]].job.height;
  assign start        = (state_r == ST_IDLE) && i_bank[start_bank_r[0]].valid
                        && (i_bank[start_bank_r[0]].job.seq == frame_r);

  // ==========================================================================
  // Texture rows needed by a row
  // ==========================================================================
  // Rows through min(H-1, t+BAND+1) and CbCr rows through
  // min(H/2-1, floor((t+BAND+1)/2) + 1), relative to the frame.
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

  // Rows complete in the band, relative to the frame and saturated
  function automatic logic [DIM_BITS-1:0] avail(input logic [ROW_BITS-1:0] diff);
    if (diff[ROW_BITS-1]) begin
      return '0;
    end else if (|diff[ROW_BITS-2:DIM_BITS]) begin
      return '1;
    end
    return diff[DIM_BITS-1:0];
  endfunction

  logic [ROW_BITS-1:0] ldiff;
  logic [ROW_BITS-1:0] cdiff;

  fdb_add #(
      .WIDTH(ROW_BITS)
  ) u_add_ldiff (
      .i_a  (tex_rows_r),
      .i_b  (~lbase_r),
      .i_cin(1'b1),
      .o_sum(ldiff)
  );

  fdb_add #(
      .WIDTH(ROW_BITS)
  ) u_add_cdiff (
      .i_a  (tex_crows_r),
      .i_b  (~cbase_r),
      .i_cin(1'b1),
      .o_sum(cdiff)
  );

  // The counts are registered before the subtract to take the port delay off
  // it. Both only grow, so the older view can only hold a row back.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      tex_rows_r  <= '0;
      tex_crows_r <= '0;
      lavail_r    <= '0;
      cavail_r    <= '0;
    end else begin
      tex_rows_r  <= i_tex_rows;
      tex_crows_r <= i_tex_crows;
      lavail_r    <= avail(ldiff);
      cavail_r    <= avail(cdiff);
    end
  end

  // ==========================================================================
  // Pixel entry
  // ==========================================================================
  logic take;
  logic row_ready;
  logic row_last;
  logic frame_last;
  logic announce_next;
  logic more_rows_r;
  logic [Y_BITS-1:0] t_next;

  assign row_ready   = (x_r != '0)
                       || ((setup_r >= SETUP_BITS'(PROJ_ROW_SETUP))
                           && (lavail_r > lrel_r) && (cavail_r > crel_r));
  assign o_med_ready = i_rst_n && (state_r == ST_RUN) && cur_ann_r && row_ready && (credit_r != '0);
  assign take = i_med_valid && o_med_ready;
  assign row_last = (DIM_BITS'(x_r) == last_x_r);
  assign frame_last = row_last && (DIM_BITS'(t_r) == last_t_r);
  assign t_next = t_r + 1'b1;

  // The next row is announced once the current row's first pixel has entered
  assign announce_next = (state_r == ST_RUN) && cur_ann_r && !next_ann_r && (x_r != '0)
                         && more_rows_r;

  function automatic logic [TEX_SLOT_BITS-1:0] next_lslot(input logic [TEX_SLOT_BITS-1:0] slot);
    return (int'(slot) == TEX_ROWS - 1) ? '0 : slot + 1'b1;
  endfunction

  function automatic logic [TEX_CSLOT_BITS-1:0] next_cslot(input logic [TEX_CSLOT_BITS-1:0] slot);
    return (int'(slot) == TEX_CROWS - 1) ? '0 : slot + 1'b1;
  endfunction

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r    <= ST_IDLE;
      frame_r    <= '0;
      height_r   <= '0;
      last_x_r   <= '0;
      last_t_r   <= '0;
      lbase_r    <= '0;
      cbase_r    <= '0;
      t_r        <= '0;
      x_r        <= '0;
      lslot_r    <= '0;
      cslot_r    <= '0;
      cur_ann_r  <= 1'b0;
      next_ann_r <= 1'b0;
      setup_r    <= '0;
      lrel_r     <= '0;
      crel_r     <= '0;
    end else begin
      if (start || announce_next) begin
        setup_r <= '0;
      end else if (setup_r < SETUP_BITS'(PROJ_ROW_SETUP)) begin
        setup_r <= setup_r + 1'b1;
      end

      if (announce_next) begin
        next_ann_r <= 1'b1;
      end

      if (start) begin
        state_r   <= ST_RUN;
        height_r  <= start_height;
        last_x_r  <= start_width - 1'b1;
        last_t_r  <= start_height - 1'b1;
        t_r       <= '0;
        x_r       <= '0;
        cur_ann_r <= 1'b1;
        lrel_r    <= luma_last('0, start_height);
        crel_r    <= chroma_last('0, start_height);
      end

      if (take) begin
        x_r <= x_r + 1'b1;
        if (row_last) begin
          x_r        <= '0;
          t_r        <= t_next;
          lslot_r    <= next_lslot(lslot_r);
          cur_ann_r  <= next_ann_r || announce_next;
          next_ann_r <= 1'b0;
          lrel_r     <= luma_last(REL_BITS'(t_next), height_r);
          crel_r     <= chroma_last(REL_BITS'(t_next), height_r);
          if (t_r[0]) begin
            cslot_r <= next_cslot(cslot_r);
          end
        end
        if (frame_last) begin
          state_r   <= ST_IDLE;
          frame_r   <= frame_r + 1'b1;
          lbase_r   <= lbase_r + ROW_BITS'(height_r);
          cbase_r   <= cbase_r + ROW_BITS'(height_r >> 1);
          cur_ann_r <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      start_bank_r <= '0;
    end else if (state_r == ST_RUN) begin
      start_bank_r <= {START_SELECTS{~frame_r[0]}};
    end
  end

  // The row check is registered, because the announcement fans out to every
  // row register of the evaluator. It is a cycle late after t_r or last_t_r
  // changes, which is harmless because x_r is zero for that cycle. The check
  // compares t_r itself, because t_next wraps to 0 after row 2047.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      more_rows_r <= 1'b0;
    end else begin
      more_rows_r <= (DIM_BITS'(t_r) < last_t_r);
    end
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
  // Evaluator inputs
  // ==========================================================================
  // The announcement reaches the evaluator a cycle after the row check, from
  // its own register, because it enables every row register there. The setup
  // count starts at zero to cover the extra cycle. Each half of a map entry
  // is selected by its own kept copy of the frame bank bit, because the
  // evaluator registers the map every cycle and a single select would drive
  // all 864 map bits.
  localparam int MAP_ENTRIES = 9;
  localparam int MAP_HALF = MAP_BITS / 2;
  localparam int MAP_SELECTS = 4 * MAP_ENTRIES;

  logic                   row_valid_r;
  logic [     Y_BITS-1:0] row_y_r;

  (* keep *)logic [MAP_SELECTS-1:0] map_bank_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      row_valid_r <= 1'b0;
    end else begin
      row_valid_r <= start || announce_next;
    end
  end

  always_ff @(posedge i_clk) begin
    if (start || announce_next) begin
      row_y_r <= start ? '0 : t_next;
    end
    map_bank_r <= {MAP_SELECTS{frame_r[0]}};
  end

  always_comb begin
    for (int entry = 0; entry < MAP_ENTRIES; entry++) begin
      for (int half = 0; half < 2; half++) begin
        o_map.h0[entry][half*MAP_HALF+:MAP_HALF] =
            i_bank[map_bank_r[2*entry+half]].rev[INDEX].h0[entry][half*MAP_HALF+:MAP_HALF];
        o_map.h1[entry][half*MAP_HALF+:MAP_HALF] =
            i_bank[map_bank_r[2*MAP_ENTRIES+2*entry+half]].rev[INDEX].h1[entry][half*MAP_HALF+:MAP_HALF];
      end
    end
  end

  assign o_row_valid = row_valid_r;
  assign o_row_y     = row_y_r;
  assign o_valid     = take;
  assign o_x         = x_r;
  assign o_code      = i_med_code;

  always_comb begin
    o_tag            = '0;
    o_tag.sel        = frame_r[0];
    o_tag.row_last   = row_last;
    o_tag.frame_last = frame_last;
    o_tag.lslot      = lslot_r;
    o_tag.cslot      = cslot_r;
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================
`ifndef SYNTHESIS
  logic [DIM_BITS-1:0] announced_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      announced_r <= '0;
    end else if (start) begin
      announced_r <= DIM_BITS'(1);
    end else if (announce_next) begin
      announced_r <= announced_r + 1'b1;
    end
  end

  initial begin
    assert (PROJ_ROW_SETUP >= 2)
    else $error("row setup must cover the refresh of the texture row counts");
    assert (BAND % 2 == 0)
    else $error("BAND must be even");
  end

  a_med_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (i_med_valid && !o_med_ready) |=> i_med_valid)
  else $error("post-filter valid dropped before the transfer");
  a_med_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (i_med_valid && !o_med_ready) |=> $stable(
      i_med_code
  ))
  else $error("post-filter code changed before the transfer");
  a_credit_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) int'(credit_r) <= REV_FIFO_DEPTH)
  else $error("credit count out of range");
  a_more_rows :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (state_r == ST_RUN && x_r != '0) |-> (more_rows_r == (DIM_BITS'(t_r) < last_t_r)))
  else $error("registered row check differs from the current row");
  a_frame_size :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    start |-> ((start_width >= DIM_BITS'(WORD_PIX))
               && (start_width <= DIM_BITS'(MAX_WIDTH))
               && (start_height >= DIM_BITS'(2))
               && !start_height[0]))
  else $error("frame size outside the supported range");
  a_row_in_frame :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    announce_next |-> (announced_r < height_r))
  else $error("rev %0d: row announced past the last row of the frame", INDEX);
  a_start_bank :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (state_r == ST_IDLE) |-> (start_bank_r == {START_SELECTS{frame_r[0]}}))
  else $error("rev %0d: frame start bank copy differs from the frame", INDEX);
  a_map_bank :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    row_valid_r |-> (map_bank_r == {MAP_SELECTS{frame_r[0]}}))
  else $error("rev %0d: map bank changed before the evaluator took the row", INDEX);
  a_setup :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (take && (x_r == '0)) |-> (setup_r >= SETUP_BITS'(PROJ_ROW_SETUP)))
  else $error("row entered before its setup time");
`endif

endmodule
