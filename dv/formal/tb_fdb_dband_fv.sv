// ============================================================================
// tb_fdb_dband_fv.sv : random pixels and post-filter reads under the checks
// ============================================================================

module tb_fdb_dband_fv;
  import fdb_pkg::*;

  localparam int CYCLES = 200_000;

  // Same width as the warper's target positions
  localparam int TPOS_BITS = POS_BITS - POS_FRAC + 1;

  typedef logic signed [TPOS_BITS-1:0] tpos_t;

  logic                        clk;
  logic                        rst_n;
  bank_t [                1:0] bank;
  logic                        pf_req;
  logic  [DBAND_SLOT_BITS-1:0] pf_slot;
  logic  [  WORD_IDX_BITS-1:0] pf_word;

  // Pixel stage of the warper, driven here instead of by the evaluator
  logic                        a_valid;
  logic                        a_last;
  logic                        a_live;
  tpos_t                       a_tx;
  tpos_t                       a_ty;
  code_t                       a_code;
  logic                        a_strip;
  logic  [         Y_BITS-1:0] a_row;

  // Tags come from a stream of their own, so the other draws keep their order
  int                          tag_seed = 7;

  fdb_dband_fv u_fv (
      .i_clk     (clk),
      .i_rst_n   (rst_n),
      .i_bank    (bank),
      .i_strip   ('0),
      .i_pf_req  (pf_req),
      .i_pf_slot (pf_slot),
      .i_pf_word (pf_word),
      .i_clr_rows('0)
  );

  initial begin
    force u_fv.u_fwd.a_valid_r = a_valid;
    force u_fv.u_fwd.a_bank_r = 1'b0;
    force u_fv.u_fwd.a_last_r = a_last;
    force u_fv.u_fwd.a_live_r = a_live;
    force u_fv.u_fwd.a_tx_r = a_tx;
    force u_fv.u_fwd.a_ty_r = a_ty;
    force u_fv.u_fwd.a_code_r = a_code;
    force u_fv.u_fwd.a_strip_r = a_strip;
    force u_fv.u_fwd.a_row_r = a_row;
  end

  // Forced flushes end rows that were never announced, so the checks on rows
  // in flight are off.
  initial begin
    $assertoff(0, u_fv.u_fwd.a_strip_held);
    $assertoff(0, u_fv.u_fwd.a_done_after_eval);
  end

  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  // ==========================================================================
  // Stimulus
  // ==========================================================================
  // Target rows are drawn up to twice the band away from the source row, so
  // that pixels beyond the band meet the drop check.
  logic granted;
  int   resets;
  int   grants;
  int   longest;
  int   writes;
  int   refused;
  int   pixel_weight;
  int   request_weight;

  initial begin
    resets         = 0;
    grants         = 0;
    longest        = 0;
    writes         = 0;
    refused        = 0;
    pixel_weight   = 80;
    request_weight = 50;
    rst_n          = 1'b0;
    pf_req         = 1'b0;
    pf_slot        = '0;
    pf_word        = '0;
    a_valid        = 1'b0;
    a_last         = 1'b0;
    a_live         = 1'b0;
    a_tx           = '0;
    a_ty           = '0;
    a_code         = '0;
    a_strip        = 1'b0;
    a_row          = '0;
    for (int b = 0; b < 2; b++) begin
      bank[b]            = '0;
      bank[b].job.width  = DIM_BITS'(MAX_WIDTH);
      bank[b].job.height = DIM_BITS'(4 * BAND);
    end

    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      @(negedge clk);
      if (cycle < 2 || $urandom_range(0, 9999) == 0) begin
        rst_n          = 1'b0;
        resets         = resets + 1;
        pixel_weight   = $urandom_range(30, 100);
        request_weight = $urandom_range(10, 100);
      end else begin
        rst_n = 1'b1;
      end

      a_valid = rst_n && u_fv.init_done && $urandom_range(0, 99) < pixel_weight;
      a_last  = $urandom_range(0, 15) == 0;
      a_live  = $urandom_range(0, 15) != 0;
      a_row   = Y_BITS'($urandom_range(2 * BAND, 3 * BAND));
      a_ty    = tpos_t'(int'(a_row) + $urandom_range(0, 4 * BAND) - 2 * BAND);
      a_tx    = tpos_t'($urandom_range(0, MAX_WIDTH - 1));
      a_code  = code_t'($urandom);
      a_strip = 1'($random(tag_seed));

      if (!rst_n) begin
        pf_req = 1'b0;
      end else if (!pf_req || granted) begin
        pf_req  = u_fv.init_done && $urandom_range(0, 99) < request_weight;
        pf_slot = DBAND_SLOT_BITS'($urandom_range(0, DBAND_ROWS - 1));
        pf_word = WORD_IDX_BITS'($urandom);
      end
    end

    $display(
        "dband sim: %0d cycles, %0d resets, %0d grants, %0d refused cycles, longest wait %0d, %0d band writes",
        CYCLES, resets, grants, refused, longest, writes);
    $finish;
  end

  always @(posedge clk) begin
    granted <= pf_req && u_fv.pf_gnt;
    if (rst_n && pf_req && u_fv.pf_gnt) begin
      grants <= grants + 1;
    end
    if (rst_n && u_fv.refused) begin
      refused <= refused + 1;
    end
    if (rst_n && int'(u_fv.refused_r) > longest) begin
      longest <= int'(u_fv.refused_r);
    end
    if (rst_n && u_fv.band_wen) begin
      writes <= writes + 1;
    end
  end

endmodule
