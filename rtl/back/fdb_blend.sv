// ============================================================================
// fdb_blend.sv : two-reference blender of one eye
// ============================================================================

module fdb_blend
  import fdb_pkg::*;
#(
    parameter int EYE = 0
) (
    input  logic        i_clk,
    input  logic        i_rst_n,
    input  bank_t [1:0] i_bank,
    input  logic  [1:0] i_pix_valid,
    output logic  [1:0] o_pix_ready,
    input  epix_t [1:0] i_pix,
    output logic        o_valid,
    input  logic        i_ready,
    output epix_t       o_pix
);

  localparam int WIN = 5;
  localparam int LOOK = 4;
  localparam int COUNT_BITS = $clog2(WIN + 1);
  localparam int OUT_DEPTH = 8;
  localparam int LEVEL_BITS = $clog2(OUT_DEPTH + 1);
  localparam int DIFF_BITS = QDEPTH_BITS + 1;
  localparam int PROD_BITS = WEIGHT_BITS + PIX_BITS;
  localparam int QPROD_BITS = DIFF_BITS + WEIGHT_BITS + 1;
  localparam int ROUND = WEIGHT_ONE / 2;
  localparam int WSHIFT = $clog2(WEIGHT_ONE);

  typedef struct packed {
    epix_t [1:0] pix;
    logic        row_last;
  } slot_t;

  // ==========================================================================
  // Frame state
  // ==========================================================================
  logic  [   SEQ_BITS-1:0] frame_r;
  logic                    active_r;
  logic  [     X_BITS-1:0] last_x_r;
  logic  [   DIM_BITS-1:0] last_t_r;
  logic  [     X_BITS-1:0] x_r;
  logic  [   DIM_BITS-1:0] t_r;
  logic  [WEIGHT_BITS-1:0] w0_r;
  logic  [WEIGHT_BITS-1:0] w1_r;
  logic  [QDEPTH_BITS-1:0] thr_r;
  logic  [            1:0] expand_r;
  logic  [            1:0] dir_left_r;
  // Only a few fields of the bank are read here.
  /* verilator lint_off UNUSEDSIGNAL */
  bank_t                   bank;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                    idle;
  logic                    start;
  logic                    join_fire;
  logic                    row_last;

  assign bank     = i_bank[frame_r[0]];
  assign start    = !active_r && idle && bank.valid && (bank.job.seq == frame_r);
  assign row_last = (x_r == last_x_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      frame_r  <= '0;
      active_r <= 1'b0;
      x_r      <= '0;
      t_r      <= '0;
    end else begin
      if (start) begin
        active_r <= 1'b1;
        x_r      <= '0;
        t_r      <= '0;
      end else if (join_fire) begin
        if (row_last) begin
          x_r <= '0;
          t_r <= t_r + 1'b1;
          if (t_r == last_t_r) begin
            active_r <= 1'b0;
            frame_r  <= frame_r + 1'b1;
          end
        end else begin
          x_r <= x_r + 1'b1;
        end
      end
    end
  end

  // Each colour product reads its own copy of the weights, kept apart in
  // synthesis, so that one weight's Booth selects do not drive all three.
  (* keep *)logic [2:0][WEIGHT_BITS-1:0] w0_mul_r;
  (* keep *)logic [2:0][WEIGHT_BITS-1:0] w1_mul_r;

  always_ff @(posedge i_clk) begin
    if (start) begin
      for (int c = 0; c < 3; c++) begin
        w0_mul_r[c] <= bank.weight[EYE];
        w1_mul_r[c] <= WEIGHT_BITS'(WEIGHT_ONE) - bank.weight[EYE];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (start) begin
      last_x_r   <= X_BITS'(bank.job.out_width - 1'b1);
      last_t_r   <= bank.job.out_height - 1'b1;
      w0_r       <= bank.weight[EYE];
      w1_r       <= WEIGHT_BITS'(WEIGHT_ONE) - bank.weight[EYE];
      thr_r      <= bank.job.blend_thr;
      expand_r   <= bank.job.expand;
      dir_left_r <= bank.dir_left[2*EYE+:2];
    end
  end

  // ==========================================================================
  // Look-ahead window
  // ==========================================================================
  // Slot 0 is the pixel being blended. Expansion toward -x needs the next
  // three pixels of the row, so a pixel leaves only once four pixels are
  // held or its row ends inside the window.
  slot_t [       WIN-1:0] win_r;
  logic  [COUNT_BITS-1:0] count_r;
  logic  [      LOOK-1:0] present;
  logic  [      LOOK-1:0] present_r;
  logic  [COUNT_BITS-1:0] count_nxt;
  logic  [      LOOK-1:0] in_row;
  logic                   lookahead_ok;
  logic                   credit_ok;
  logic                   emit;
  logic                   space;
  logic  [LEVEL_BITS-1:0] out_level;
  logic                   s1_valid_r;
  logic                   s2_valid_r;
  logic                   s3_valid_r;

  always_comb begin
    logic same_row;
    present   = present_r;
    same_row  = present[0];
    in_row[0] = same_row;
    for (int k = 1; k < LOOK; k++) begin
      same_row  = same_row && present[k] && !win_r[k-1].row_last;
      in_row[k] = same_row;
    end
    lookahead_ok = present[LOOK-1];
    for (int k = 0; k < LOOK; k++) begin
      if (present[k] && win_r[k].row_last) begin
        lookahead_ok = 1'b1;
      end
    end
  end

  // Output credits
  // The free queue entries less the pixels in stages 1 to 3 are counted in a
  // register, so the window advance waits on no adder behind the queue level.
  logic [LEVEL_BITS-1:0] credit_r;
  logic                  out_pop;

  assign out_pop = o_valid && i_ready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      credit_r <= LEVEL_BITS'(OUT_DEPTH);
    end else begin
      credit_r <= credit_r + LEVEL_BITS'(out_pop) - LEVEL_BITS'(emit);
    end
  end

  assign credit_ok = (credit_r != '0);
  assign emit = present[0] && lookahead_ok && credit_ok;
  assign space = active_r && (int'(count_r) < WIN);
  assign join_fire = space && (&i_pix_valid);
  assign o_pix_ready = space ? {i_pix_valid[0], i_pix_valid[1]} : 2'b00;
  assign idle = (count_r == '0) && !s1_valid_r && !s2_valid_r && !s3_valid_r;

  // The window fill is also kept as a thermometer, so the advance does not
  // decode the count.
  assign count_nxt = count_r + COUNT_BITS'(join_fire) - COUNT_BITS'(emit);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      present_r <= '0;
    end else begin
      for (int k = 0; k < LOOK; k++) begin
        present_r[k] <= (int'(count_nxt) > k);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      count_r <= '0;
    end else begin
      count_r <= count_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    for (int k = 0; k < WIN; k++) begin
      if (join_fire && (int'(count_r) - int'(emit) == k)) begin
        win_r[k].pix      <= i_pix;
        win_r[k].row_last <= row_last;
      end else if (emit && (k < WIN - 1)) begin
        win_r[k] <= win_r[k+1];
      end
    end
  end

  // ==========================================================================
  // Hole expansion
  // ==========================================================================
  // An outside pixel is neither valid nor a hole, like a position beyond
  // the frame edge, so it neither spreads a hole nor takes one.
  logic [1:0][LOOK-2:0] hist_r;
  logic [1:0]           hole;
  logic [1:0]           keep;

  always_comb begin
    for (int r = 0; r < 2; r++) begin
      logic expanded;
      hole[r]  = !win_r[0].pix[r].valid && !win_r[0].pix[r].outside;
      expanded = hole[r];
      for (int k = 1; k < LOOK; k++) begin
        if (k <= int'(expand_r)) begin
          if (dir_left_r[r]) begin
            expanded = expanded || (in_row[k] && !win_r[k].pix[r].valid && !win_r[k].pix[r].outside);
          end else begin
            expanded = expanded || hist_r[r][k-1];
          end
        end
      end
      keep[r] = !expanded;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      hist_r <= '0;
    end else if (emit) begin
      for (int r = 0; r < 2; r++) begin
        hist_r[r] <= win_r[0].row_last ? '0 : {hist_r[r][LOOK-3:0], hole[r]};
      end
    end
  end

  // ==========================================================================
  // Stage 1: window output
  // ==========================================================================
  epix_t [1:0] s1_pix_r;
  logic  [1:0] s1_keep_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s1_valid_r <= 1'b0;
    end else begin
      s1_valid_r <= emit;
    end
  end

  always_ff @(posedge i_clk) begin
    if (emit) begin
      s1_pix_r  <= win_r[0].pix;
      s1_keep_r <= keep;
    end
  end

  // ==========================================================================
  // Stage 2: depth differences and weighted samples
  // ==========================================================================
  epix_t       [          1:0]                                s2_pix_r;
  logic        [          1:0]                                s2_keep_r;
  logic signed [DIFF_BITS-1:0]                                s2_d01_r;
  logic signed [DIFF_BITS-1:0]                                s2_d10_r;
  logic        [          1:0][           2:0][PROD_BITS-1:0] s2_prod_r;
  logic signed [          1:0][QPROD_BITS-1:0]                q_prod;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s2_valid_r <= 1'b0;
    end else begin
      s2_valid_r <= s1_valid_r;
    end
  end

  // Entry k is the inverse depth of side k less that of the other side
  logic [1:0][DIFF_BITS-1:0] diff;

  for (genvar k = 0; k < 2; k++) begin : g_diff
    fdb_add #(
        .WIDTH(DIFF_BITS)
    ) u_add_diff (
        .i_a  ({1'b0, s1_pix_r[k].q}),
        .i_b  ({1'b1, ~s1_pix_r[1-k].q}),
        .i_cin(1'b1),
        .o_sum(diff[k])
    );
  end

  always_ff @(posedge i_clk) begin
    s2_pix_r <= s1_pix_r;
    s2_keep_r <= s1_keep_r;
    s2_d01_r <= diff[0];
    s2_d10_r <= diff[1];
    s2_prod_r[0][0] <= w0_mul_r[0] * s1_pix_r[0].y;
    s2_prod_r[0][1] <= w0_mul_r[1] * s1_pix_r[0].cb;
    s2_prod_r[0][2] <= w0_mul_r[2] * s1_pix_r[0].cr;
    s2_prod_r[1][0] <= w1_mul_r[0] * s1_pix_r[1].y;
    s2_prod_r[1][1] <= w1_mul_r[1] * s1_pix_r[1].cb;
    s2_prod_r[1][2] <= w1_mul_r[2] * s1_pix_r[1].cr;
  end

  fdb_mul #(
      .A_BITS(DIFF_BITS),
      .B_BITS(WEIGHT_BITS + 1),
      .P_BITS(QPROD_BITS)
  ) u_mul_q0 (
      .i_clk(i_clk),
      .i_a  ($signed({1'b0, s1_pix_r[0].q})),
      .i_b  ($signed({1'b0, w0_r})),
      .o_p  (q_prod[0])
  );

  fdb_mul #(
      .A_BITS(DIFF_BITS),
      .B_BITS(WEIGHT_BITS + 1),
      .P_BITS(QPROD_BITS)
  ) u_mul_q1 (
      .i_clk(i_clk),
      .i_a  ($signed({1'b0, s1_pix_r[1].q})),
      .i_b  ($signed({1'b0, w1_r})),
      .o_p  (q_prod[1])
  );

  // ==========================================================================
  // Stage 3: threshold test and blended samples
  // ==========================================================================
  epix_t       [          1:0]               s3_pix_r;
  logic        [          1:0]               s3_keep_r;
  logic                                      s3_apart_r;
  logic                                      s3_q0_nearer_r;
  logic        [          2:0][PIX_BITS-1:0] s3_mix_r;
  logic signed [DIFF_BITS-1:0]               thr;

  assign thr = $signed({1'b0, thr_r});

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s3_valid_r <= 1'b0;
    end else begin
      s3_valid_r <= s2_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    s3_pix_r       <= s2_pix_r;
    s3_keep_r      <= s2_keep_r;
    s3_apart_r     <= (s2_d01_r > thr) || (s2_d10_r > thr);
    s3_q0_nearer_r <= s2_d01_r > 0;
    for (int c = 0; c < 3; c++) begin
      s3_mix_r[c] <= PIX_BITS'((PROD_BITS'(s2_prod_r[0][c]) + s2_prod_r[1][c]
                                + PROD_BITS'(ROUND)) >> WSHIFT);
    end
  end

  // ==========================================================================
  // Selection
  // ==========================================================================
  logic  [QPROD_BITS-1:0] q_save;
  logic  [QPROD_BITS-1:0] q_carry;
  logic  [QPROD_BITS-1:0] q_sum;
  logic  [           1:0] cand;
  epix_t                  mixed;
  epix_t                  result;

  // Rounded depth sum
  // The rounding constant is folded in by one carry-save row, and the two
  // words go through the prefix adder. A plain three-input add was built as
  // a ripple chain in the whole-block netlist.
  localparam logic [QPROD_BITS-1:0] Q_ROUND = QPROD_BITS'(ROUND);

  assign q_save  = q_prod[0] ^ q_prod[1] ^ Q_ROUND;
  assign q_carry = ((q_prod[0] & q_prod[1]) | ((q_prod[0] ^ q_prod[1]) & Q_ROUND)) << 1;

  fdb_add #(
      .WIDTH(QPROD_BITS)
  ) u_add_q_sum (
      .i_a  (q_save),
      .i_b  (q_carry),
      .i_cin(1'b0),
      .o_sum(q_sum)
  );

  always_comb begin
    mixed       = '0;
    mixed.valid = 1'b1;
    mixed.y     = s3_mix_r[0];
    mixed.cb    = s3_mix_r[1];
    mixed.cr    = s3_mix_r[2];
    mixed.q     = QDEPTH_BITS'(q_sum >> WSHIFT);

    cand        = (|s3_keep_r) ? s3_keep_r : {s3_pix_r[1].valid, s3_pix_r[0].valid};

    if (s3_pix_r[0].outside) begin
      result         = '0;
      result.outside = 1'b1;
    end else if ((w0_r == WEIGHT_BITS'(WEIGHT_ONE)) && s3_pix_r[0].valid) begin
      result = s3_pix_r[0];
    end else if ((w1_r == WEIGHT_BITS'(WEIGHT_ONE)) && s3_pix_r[1].valid) begin
      result = s3_pix_r[1];
    end else if (&cand) begin
      if (s3_apart_r) begin
        result = s3_q0_nearer_r ? s3_pix_r[0] : s3_pix_r[1];
      end else begin
        result = mixed;
      end
    end else if (cand[0]) begin
      result = s3_pix_r[0];
    end else if (cand[1]) begin
      result = s3_pix_r[1];
    end else begin
      result = '0;
    end
  end

  // ==========================================================================
  // Output queue
  // ==========================================================================
  logic out_ready;

  fdb_fifo #(
      .WIDTH($bits(epix_t)),
      .DEPTH(OUT_DEPTH)
  ) u_out (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(s3_valid_r),
      .o_ready(out_ready),
      .i_data (result),
      .o_valid(o_valid),
      .i_ready(i_ready),
      .o_data (o_pix),
      .o_level(out_level)
  );

  // ==========================================================================
  // Assertions
  // ==========================================================================
`ifndef SYNTHESIS
  for (genvar r = 0; r < 2; r++) begin : g_in_check
    a_in_stable :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_pix_valid[r] && !o_pix_ready[r]) |=> i_pix_valid[r])
    else $error("reference %0d valid dropped before the transfer", r);
    a_in_payload :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_pix_valid[r] && !o_pix_ready[r]) |=> $stable(
        i_pix[r]
    ))
    else $error("reference %0d pixel changed while stalled", r);
  end
  a_outside_agree :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    join_fire |-> (i_pix[0].outside == i_pix[1].outside))
  else $error("the two references disagree on an outside pixel");
  a_outside_fields :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (join_fire && i_pix[0].outside) |-> (i_pix[0] == i_pix[1]) && !i_pix[0].valid
        && ({i_pix[0].y, i_pix[0].cb, i_pix[0].cr, i_pix[0].q} == '0))
  else $error("outside pixel with other fields set");
  a_out_space :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) s3_valid_r |-> out_ready)
  else $error("blended pixel with no output space");
  a_credit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    int'(credit_r) == OUT_DEPTH - int'(out_level) - int'(s1_valid_r) - int'(s2_valid_r)
                      - int'(s3_valid_r))
  else $error("output credits differ from the queue and stages 1 to 3");
  for (genvar k = 0; k < LOOK; k++) begin : g_present_check
    a_present :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) present_r[k] == (int'(count_r) > k))
    else $error("window fill thermometer differs from the count at slot %0d", k);
  end
  a_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) int'(count_r) <= WIN)
  else $error("window overflow");
  a_hole_zero :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (o_valid && !o_pix.valid) |-> ({o_pix.y, o_pix.cb, o_pix.cr, o_pix.q} == '0))
  else $error("hole or outside pixel with nonzero fields");
  a_outside_only :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (o_valid && o_pix.outside) |-> !o_pix.valid)
  else $error("pixel both outside and valid");
  a_bank_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    active_r |-> (bank.valid && (bank.job.seq == frame_r)))
  else $error("bank of the running frame released or reloaded");
  a_no_ready_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !active_r |-> (o_pix_ready == 2'b00))
  else $error("pixel accepted outside a frame");
`endif

endmodule
