// ============================================================================
// fdb_dband_fv.sv : band grant bound and warper slot window
// ============================================================================

module fdb_dband_fv
  import fdb_pkg::*;
#(
    parameter int WAIT_MAX = 4
) (
    input logic                     i_clk,
    input logic                     i_rst_n,
    input bank_t  [            1:0] i_bank,
    input strip_t [STRIP_SLOTS-1:0] i_strip,

    // Post-filter requests
    input logic                       i_pf_req,
    input logic [DBAND_SLOT_BITS-1:0] i_pf_slot,
    input logic [  WORD_IDX_BITS-1:0] i_pf_word,

    input logic [ROW_BITS-1:0] i_clr_rows
);

  localparam int WAIT_BITS = $clog2(WAIT_MAX + 2);

  typedef logic [DBAND_SLOT_BITS-1:0] slot_t;

  // Target slot of a pixel on its source row's slot, at most BAND rows away
  function automatic logic in_window(input slot_t slot, input slot_t row_slot);
    int distance;
    distance = int'(slot) - int'(row_slot);
    if (distance < 0) begin
      distance = distance + DBAND_ROWS;
    end
    return int'(slot) < DBAND_ROWS && (distance <= BAND || distance >= DBAND_ROWS - BAND);
  endfunction

  // ==========================================================================
  // Warper and band
  // ==========================================================================
  logic                      init_done;
  logic                      band_ren;
  slot_t                     band_rslot;
  logic  [WORD_IDX_BITS-1:0] band_rword;
  logic  [   EWORD_BITS-1:0] band_rdata;
  logic                      band_wen;
  slot_t                     band_wslot;
  logic  [WORD_IDX_BITS-1:0] band_wword;
  logic  [   EWORD_BITS-1:0] band_wdata;
  logic                      band_wnext;
  logic  [WORD_IDX_BITS-1:0] band_wnext_word;
  logic                      band_hold;
  logic                      pf_gnt;

  // Outputs that no property reads
  /* verilator lint_off UNUSEDSIGNAL */
  logic                      pf_rvalid;
  logic  [   EWORD_BITS-1:0] pf_rdata;
  logic  [     ROW_BITS-1:0] done_rows;
  /* verilator lint_on UNUSEDSIGNAL */

  /* verilator lint_off PINCONNECTEMPTY */
  fdb_fwd #(
      .INDEX(0)
  ) u_fwd (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_bank           (i_bank),
      .i_strip          (i_strip),
      .i_dep_valid      (1'b0),
      .o_dep_ready      (),
      .i_dep_data       ('0),
      .o_band_drop      (),
      .o_band_drop_bank (),
      .i_band_init_done (init_done),
      .i_clr_rows       (i_clr_rows),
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
      .i_band_hold      (band_hold),
      .o_done_rows      (done_rows),
      .o_busy           ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  fdb_dband #(
      .INDEX   (0),
      .WAIT_MAX(WAIT_MAX)
  ) u_band (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .o_init_done     (init_done),
      .i_fwd_ren       (band_ren),
      .i_fwd_rslot     (band_rslot),
      .i_fwd_rword     (band_rword),
      .o_fwd_rdata     (band_rdata),
      .i_fwd_wen       (band_wen),
      .i_fwd_wslot     (band_wslot),
      .i_fwd_wword     (band_wword),
      .i_fwd_wdata     (band_wdata),
      .i_fwd_wnext     (band_wnext),
      .i_fwd_wnext_word(band_wnext_word),
      .o_fwd_hold      (band_hold),
      .i_pf_req        (i_pf_req),
      .i_pf_slot       (i_pf_slot),
      .i_pf_word       (i_pf_word),
      .o_pf_gnt        (pf_gnt),
      .o_pf_rvalid     (pf_rvalid),
      .o_pf_rdata      (pf_rdata)
  );

  // ==========================================================================
  // Refused post-filter cycles
  // ==========================================================================
  logic [WAIT_BITS-1:0] refused_r;
  logic                 refused;

  assign refused = i_pf_req && init_done && !pf_gnt;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      refused_r <= '0;
    end else if (refused) begin
      refused_r <= refused_r + 1'b1;
    end else begin
      refused_r <= '0;
    end
  end

  // ==========================================================================
  // Source row slot of each z-test stage
  // ==========================================================================
  // The request register takes the row slot of its pixel, and the later
  // stages carry it along with the target slot.
  slot_t op_row_r;
  slot_t m_row_r;
  slot_t wb_row_r;
  logic  op_pix;
  logic  m_pix;

  assign op_pix = u_fwd.op_r.kind == 2'd1;
  assign m_pix  = u_fwd.m_r.kind == 2'd1;

  always_ff @(posedge i_clk) begin
    if (!band_hold) begin
      op_row_r <= u_fwd.zslot_r;
    end
    m_row_r <= op_row_r;
    if (m_pix) begin
      wb_row_r <= m_row_r;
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

  // Post-filter requests keep their word until granted, and the warper's
  // pixels only start after the sweep, as the frame start waits for it.
  logic                       req_r;
  logic                       gnt_r;
  logic [DBAND_SLOT_BITS-1:0] slot_r;
  logic [  WORD_IDX_BITS-1:0] word_r;

  always_ff @(posedge i_clk) begin
    req_r  <= i_rst_n && i_pf_req;
    gnt_r  <= pf_gnt;
    slot_r <= i_pf_slot;
    word_r <= i_pf_word;
  end

  always_comb begin
    if (i_rst_n && req_r && !gnt_r) begin
      assume (i_pf_req && i_pf_slot == slot_r && i_pf_word == word_r);
    end
    if (!init_done) begin
      assume (!i_pf_req && !u_fwd.a_valid_r);
    end
  end

  l_wait :
  assert property (@(posedge i_clk) !i_rst_n || u_band.wait_r == refused_r);
  l_hold :
  assert property (@(posedge i_clk) !i_rst_n || u_band.hold_r == (int'(refused_r) == WAIT_MAX));
  l_zslot :
  assert property (@(posedge i_clk) !i_rst_n || int'(u_fwd.zslot_r) < DBAND_ROWS);
  l_init_quiet :
  assert property (@(posedge i_clk)
    !i_rst_n || init_done || (!op_pix && !m_pix && !u_fwd.wb_valid_r && refused_r == '0));
  l_op_window :
  assert property (@(posedge i_clk) !i_rst_n || !op_pix || in_window(u_fwd.op_r.slot, op_row_r));
  l_m_window :
  assert property (@(posedge i_clk) !i_rst_n || !m_pix || in_window(u_fwd.m_r.slot, m_row_r));
  l_wb_window :
  assert property (@(posedge i_clk) !i_rst_n || !u_fwd.wb_valid_r || in_window(
      u_fwd.wb_slot_r, wb_row_r
  ));

  p_grant_bound :
  assert property (@(posedge i_clk) !i_rst_n || int'(refused_r) <= WAIT_MAX);
  p_read_window :
  assert property (@(posedge i_clk) !i_rst_n || !band_ren || in_window(band_rslot, op_row_r));
  p_write_window :
  assert property (@(posedge i_clk) !i_rst_n || !band_wen || in_window(band_wslot, wb_row_r));
`else
  l_wait :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) u_band.wait_r == refused_r)
  else $error("band: wait counter differs from the refused cycles");
  l_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    u_band.hold_r == (int'(refused_r) == WAIT_MAX))
  else $error("band: hold differs from the refused cycles");
  l_zslot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) int'(u_fwd.zslot_r) < DBAND_ROWS)
  else $error("band: row slot of the warper beyond the ring");
  l_init_quiet :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !init_done |-> !op_pix && !m_pix && !u_fwd.wb_valid_r && refused_r == '0)
  else $error("band: warper or post-filter active during the sweep");
  l_op_window :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) op_pix |-> in_window(
      u_fwd.op_r.slot, op_row_r
  ))
  else $error("band: request register outside the row window");
  l_m_window :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) m_pix |-> in_window(
      u_fwd.m_r.slot, m_row_r
  ))
  else $error("band: merge stage outside the row window");
  l_wb_window :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) u_fwd.wb_valid_r |-> in_window(
      u_fwd.wb_slot_r, wb_row_r
  ))
  else $error("band: write-back register outside the row window");

  p_grant_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_pf_req && init_done |-> ##[0:WAIT_MAX] pf_gnt)
  else $error("band: post-filter read refused more than WAIT_MAX cycles");
  p_read_window :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) band_ren |-> in_window(
      band_rslot, op_row_r
  ))
  else $error("band: warper reads a slot outside its row window");
  p_write_window :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) band_wen |-> in_window(
      band_wslot, wb_row_r
  ))
  else $error("band: warper writes a slot outside its row window");
`endif

endmodule
