// ============================================================================
// fdb_proj.sv : incremental projective map evaluator
// ============================================================================

module fdb_proj
  import fdb_pkg::*;
#(
    parameter int TAG_BITS = 1,
    parameter int INDEX    = 0,
    parameter int MESH     = 0
) (
    input  logic                       i_clk,
    input  logic                       i_rst_n,
    input  map_t        [      MESH:0] i_map,
    input  logic                       i_row_valid,
    input  logic        [  Y_BITS-1:0] i_row_y,
    input  logic                       i_valid,
    input  logic        [  X_BITS-1:0] i_x,
    input  code_t                      i_code,
    input  logic        [TAG_BITS-1:0] i_tag,
    // The seed ports are tied off in forward use
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic                       i_seed_valid,
    input  mseed_t                     i_seed,
    input  logic                       i_cell_first,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                       o_valid,
    output logic                       o_ok,
    output pos_t                       o_u,
    output pos_t                       o_v,
    output logic                       o_u_guard,
    output logic                       o_v_guard,
    output logic signed [MAP_BITS-1:0] o_w,
    output code_t                      o_code,
    output logic        [  X_BITS-1:0] o_x,
    output logic        [  Y_BITS-1:0] o_y,
    output logic        [TAG_BITS-1:0] o_tag
);

  // ==========================================================================
  // Widths
  // ==========================================================================
  // A and B are kept modulo 2^ACC_BITS and X, Y, W modulo 2^EVAL_BITS. Maps
  // from the operating range never wrap, and the wrap keeps the result a
  // defined function of the table outside it. The mesh use keeps wider
  // terms of its own (fdb_proj_seed) and hands them over floored to the
  // forward scale. The code products need only the low TERM_BITS of a term.
  localparam int TERMS = 6;
  localparam int ACC_BITS = 64;
  localparam int EVAL_BITS = XT_BITS + XT_SHIFT;
  localparam int H1_SHIFT = MAP_H1_XY_FRAC - MAP_XY_FRAC;
  localparam int TERM_BITS = EVAL_BITS + H1_SHIFT;
  localparam int OP_BITS = ((X_BITS > Y_BITS) ? X_BITS : Y_BITS) + 2;
  localparam int CODE_OP = DEPTH_BITS + 1;
  localparam int RECIP_OP = RECIP_BITS + 1;
  localparam int POS_PROD = XT_BITS + RECIP_OP;
  localparam int SHIFT_MIN = W_MIN_MSB - 7;
  localparam int SHIFT_SPAN = RECIP_IN_BITS - 2 - W_MIN_MSB;
  localparam int ROUND_BITS = POS_PROD - SHIFT_MIN;
  localparam int CODE_LAT = 3;
  localparam int RECIP_AT = CODE_LAT + 2;
  localparam int MUL_AT = RECIP_AT + RECIP_LAT;
  localparam int STAGES = MUL_AT + 3;
  localparam int BLOCK_BITS = $clog2(RESEED_PERIOD);
  localparam int JOB_BITS = $clog2(TERMS);

  typedef logic signed [ACC_BITS-1:0] acc_t;
  typedef logic signed [EVAL_BITS-1:0] eval_t;
  typedef logic signed [TERM_BITS-1:0] term_t;
  typedef logic signed [XT_BITS-1:0] xt_t;

  typedef struct packed {
    code_t               code;
    logic [X_BITS-1:0]   x;
    logic [Y_BITS-1:0]   y;
    logic [TAG_BITS-1:0] tag;
  } meta_t;

  // ==========================================================================
  // Row announcement
  // ==========================================================================
  // Term j is row j of H0 for j < 3 and row j-3 of H1 otherwise. The mesh use
  // takes the maps of the row's even and odd strip, the forward use one map.
  localparam int MAPS = MESH + 1;

  map_entry_t [  MAPS-1:0][TERMS-1:0] col_next_r;
  map_entry_t [  MAPS-1:0][TERMS-1:0] row_next_r;
  map_entry_t [  MAPS-1:0][TERMS-1:0] const_next_r;
  logic       [Y_BITS-1:0]            y_next_r;
  logic       [Y_BITS-1:0]            y_r;

  function automatic map_entry_t map_entry(input map_t map, input int term, input int column);
    return (term < 3) ? map.h0[3*term+column] : map.h1[3*(term-3)+column];
  endfunction

  // The maps are taken into map_r in every cycle, and the announced entries
  // are loaded from there a cycle later by copies of the announcement, one
  // per half entry, so that no net enables the whole map. The setup job reads
  // its first entry no earlier than that.
  localparam int HALF = MAP_BITS / 2;
  localparam int LOAD_COPIES = 6 * TERMS;

  map_t       [MAPS-1:0]            map_r;
  map_entry_t [MAPS-1:0][TERMS-1:0] col_map;
  map_entry_t [MAPS-1:0][TERMS-1:0] row_map;
  map_entry_t [MAPS-1:0][TERMS-1:0] const_map;

  always_ff @(posedge i_clk) begin
    map_r <= i_map;
  end

  always_comb begin
    for (int m = 0; m < MAPS; m++) begin
      for (int j = 0; j < TERMS; j++) begin
        col_map[m][j]   = map_entry(map_r[m], j, 0);
        row_map[m][j]   = map_entry(map_r[m], j, 1);
        const_map[m][j] = map_entry(map_r[m], j, 2);
      end
    end
  end

  (* keep *) logic [MAPS-1:0][LOAD_COPIES-1:0] row_load_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      row_load_r <= '0;
    end else begin
      row_load_r <= {(MAPS * LOAD_COPIES) {i_row_valid}};
    end
  end

  for (genvar m = 0; m < MAPS; m++) begin : g_map_load
    for (genvar j = 0; j < TERMS; j++) begin : g_row_load
      for (genvar h = 0; h < 2; h++) begin : g_half
        always_ff @(posedge i_clk) begin
          if (row_load_r[m][6*j+h]) begin
            col_next_r[m][j][h*HALF+:HALF] <= col_map[m][j][h*HALF+:HALF];
          end
          if (row_load_r[m][6*j+2+h]) begin
            row_next_r[m][j][h*HALF+:HALF] <= row_map[m][j][h*HALF+:HALF];
          end
          if (row_load_r[m][6*j+4+h]) begin
            const_next_r[m][j][h*HALF+:HALF] <= const_map[m][j][h*HALF+:HALF];
          end
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_row_valid) begin
      y_next_r <= i_row_y;
    end
  end

  logic              pixel_in;
  logic              row_first;
  term_t [TERMS-1:0] term;
  eval_t [      2:0] hom_sum;

  assign pixel_in  = i_valid;
  assign row_first = pixel_in && (i_x == '0);

  // ==========================================================================
  // Terms of the forward use
  // ==========================================================================
  if (MESH == 0) begin : g_row
    // Shared multiplier sequencer
    // A setup job forms row[j]*y + const[j] for the announced row, a reseed
    // job forms col[j]*x0 + base[j] for the next block of the current row.
    // Setup wins a tie because it has the tighter deadline.
    acc_t       [   TERMS-1:0] base_next_r;
    acc_t       [   TERMS-1:0] seed_r;
    map_entry_t [   TERMS-1:0] col_r;
    acc_t       [   TERMS-1:0] base_r;
    logic                      setup_pend_r;
    logic                      reseed_pend_r;
    logic       [ OP_BITS-1:0] reseed_x_r;
    logic                      job_busy_r;
    logic                      job_reseed_r;
    logic       [JOB_BITS-1:0] job_term_r;
    logic                      job_start;
    logic                      job_start_reseed;
    logic                      issue;
    map_entry_t                issue_coef;
    logic       [ OP_BITS-1:0] issue_op;
    acc_t                      issue_add;
    logic       [         1:0] res_valid_r;
    logic       [         1:0] res_reseed_r;
    logic       [JOB_BITS-1:0] res_term_r       [2];
    acc_t                      res_add_r        [2];
    acc_t                      job_prod;
    logic                      block_first;

    assign block_first      = pixel_in && (i_x[BLOCK_BITS-1:0] == '0);
    assign job_start        = !job_busy_r && (setup_pend_r || reseed_pend_r);
    assign job_start_reseed = !setup_pend_r;
    assign issue            = job_busy_r;

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        setup_pend_r  <= 1'b0;
        reseed_pend_r <= 1'b0;
        job_busy_r    <= 1'b0;
        job_reseed_r  <= 1'b0;
        job_term_r    <= '0;
        res_valid_r   <= '0;
      end else begin
        if (i_row_valid) begin
          setup_pend_r <= 1'b1;
        end else if (job_start && !job_start_reseed) begin
          setup_pend_r <= 1'b0;
        end

        if (block_first) begin
          reseed_pend_r <= 1'b1;
        end else if (job_start && job_start_reseed) begin
          reseed_pend_r <= 1'b0;
        end

        if (job_start) begin
          job_busy_r   <= 1'b1;
          job_reseed_r <= job_start_reseed;
          job_term_r   <= '0;
        end else if (job_busy_r) begin
          if (int'(job_term_r) == TERMS - 1) begin
            job_busy_r <= 1'b0;
          end
          job_term_r <= job_term_r + 1'b1;
        end

        res_valid_r <= {res_valid_r[0], issue};
      end
    end

    always_ff @(posedge i_clk) begin
      if (block_first) begin
        reseed_x_r <= OP_BITS'(i_x) + OP_BITS'(RESEED_PERIOD);
      end
    end

    always_comb begin
      issue_coef = '0;
      issue_add  = '0;
      issue_op   = job_reseed_r ? reseed_x_r : OP_BITS'(y_next_r);
      for (int j = 0; j < TERMS; j++) begin
        if (int'(job_term_r) == j) begin
          issue_coef = job_reseed_r ? col_r[j] : row_next_r[0][j];
          issue_add  = job_reseed_r ? base_r[j] : acc_t'(const_next_r[0][j]);
        end
      end
    end

    fdb_mul #(
        .A_BITS(OP_BITS),
        .B_BITS(MAP_BITS),
        .P_BITS(ACC_BITS),
        .LAT   (2)
    ) u_mul_job (
        .i_clk(i_clk),
        .i_a  (issue_op),
        .i_b  (issue_coef),
        .o_p  (job_prod)
    );

    acc_t job_sum;

    fdb_add #(
        .WIDTH(ACC_BITS)
    ) u_add_job (
        .i_a  (job_prod),
        .i_b  (res_add_r[1]),
        .i_cin(1'b0),
        .o_sum(job_sum)
    );

    always_ff @(posedge i_clk) begin
      res_reseed_r  <= {res_reseed_r[0], job_reseed_r};
      res_term_r[0] <= job_term_r;
      res_term_r[1] <= res_term_r[0];
      res_add_r[0]  <= issue_add;
      res_add_r[1]  <= res_add_r[0];
      for (int j = 0; j < TERMS; j++) begin
        if (res_valid_r[1] && int'(res_term_r[1]) == j) begin
          if (res_reseed_r[1]) begin
            seed_r[j] <= job_sum;
          end else begin
            base_next_r[j] <= job_sum;
          end
        end
      end
    end

    // Incremental terms
    // The term selects leave out i_valid, which only enables the registers,
    // so that the port does not drive the select fan-out of every term bit.
    acc_t [TERMS-1:0] acc_r;
    logic             x_row_start;
    logic             x_block_start;
    acc_t [TERMS-1:0] step;

    assign x_row_start   = (i_x == '0);
    assign x_block_start = (i_x[BLOCK_BITS-1:0] == '0);

    for (genvar j = 0; j < TERMS; j++) begin : g_step
      fdb_add #(
          .WIDTH(ACC_BITS)
      ) u_add_step (
          .i_a  (acc_r[j]),
          .i_b  (acc_t'(col_r[j])),
          .i_cin(1'b0),
          .o_sum(step[j])
      );
    end

    always_ff @(posedge i_clk) begin
      if (row_first) begin
        col_r  <= col_next_r[0];
        base_r <= base_next_r;
      end
      if (pixel_in) begin
        for (int j = 0; j < TERMS; j++) begin
          if (x_row_start) begin
            acc_r[j] <= base_next_r[j];
          end else if (x_block_start) begin
            acc_r[j] <= seed_r[j];
          end else begin
            acc_r[j] <= step[j];
          end
        end
      end
    end

    always_comb begin
      for (int j = 0; j < TERMS; j++) begin
        term[j] = term_t'(acc_r[j]);
      end
    end
  end else begin : g_mesh
    // Terms of the reverse mesh use
    // Bit 0 of the tag is the strip parity of the pixel's code. It picks the
    // terms of that strip in the cycle the terms step, from one kept copy
    // per term, so that no register drives the select of every term bit.
    term_t [1:0][TERMS-1:0] strip_term;

    (* keep *) logic [TERMS-1:0] strip_sel_r;

    fdb_proj_seed #(
        .INDEX   (INDEX),
        .OUT_BITS(TERM_BITS)
    ) u_seed (
        .i_clk       (i_clk),
        .i_rst_n     (i_rst_n),
        .i_col       (col_next_r),
        .i_row       (row_next_r),
        .i_const     (const_next_r),
        .i_seed_valid(i_seed_valid),
        .i_seed      (i_seed),
        .i_valid     (pixel_in),
        .i_cell_first(i_cell_first),
        .o_term      (strip_term)
    );

    always_ff @(posedge i_clk) begin
      strip_sel_r <= {TERMS{i_tag[0]}};
    end

    always_comb begin
      for (int j = 0; j < TERMS; j++) begin
        term[j] = strip_term[strip_sel_r[j]][j];
      end
    end
  end

  // ==========================================================================
  // Code products
  // ==========================================================================
  // Each multiplier reads its own copy of the code, kept apart in synthesis,
  // so that one Booth encoder does not drive the rows of all three. The W
  // product keeps only the bits of the homogeneous sum.
  (* keep *) code_t code_r[3];

  eval_t [2:0] code_term;
  eval_t [2:0] term_d_r[CODE_LAT];

  always_ff @(posedge i_clk) begin
    for (int k = 0; k < 3; k++) begin
      code_r[k] <= i_code;
    end
  end

  for (genvar k = 0; k < 3; k++) begin : g_code_mul
    localparam int BITS = (k < 2) ? TERM_BITS : EVAL_BITS;

    logic signed [BITS-1:0] code_prod;

    fdb_mul #(
        .A_BITS(CODE_OP),
        .B_BITS(BITS),
        .P_BITS(BITS),
        .LAT   (CODE_LAT)
    ) u_mul_code (
        .i_clk(i_clk),
        .i_a  ({1'b0, code_r[k]}),
        .i_b  (BITS'(term[3+k])),
        .o_p  (code_prod)
    );

    if (k < 2) begin : g_xy
      assign code_term[k] = eval_t'(code_prod >>> H1_SHIFT);
    end else begin : g_w
      assign code_term[k] = eval_t'(code_prod);
    end
  end

  always_ff @(posedge i_clk) begin
    for (int k = 0; k < 3; k++) begin
      term_d_r[0][k] <= eval_t'(term[k]);
    end
    for (int s = 1; s < CODE_LAT; s++) begin
      term_d_r[s] <= term_d_r[s-1];
    end
  end

  // Homogeneous sums
  for (genvar k = 0; k < 3; k++) begin : g_hom
    fdb_add #(
        .WIDTH(EVAL_BITS)
    ) u_add_hom (
        .i_a  (term_d_r[CODE_LAT-1][k]),
        .i_b  (code_term[k]),
        .i_cin(1'b0),
        .o_sum(hom_sum[k])
    );
  end

  // ==========================================================================
  // Pixel metadata
  // ==========================================================================
  logic  [STAGES:1] valid_r;
  meta_t            meta_r  [1:STAGES];

  always_ff @(posedge i_clk) begin
    if (row_first) begin
      y_r <= y_next_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= '0;
    end else begin
      valid_r <= {valid_r[STAGES-1:1], pixel_in};
    end
  end

  always_ff @(posedge i_clk) begin
    meta_r[1] <= '{code: i_code, x: i_x, y: row_first ? y_next_r : y_r, tag: i_tag};
    for (int s = 2; s <= STAGES; s++) begin
      meta_r[s] <= meta_r[s-1];
    end
  end

  // ==========================================================================
  // Homogeneous point
  // ==========================================================================
  eval_t                      x_r;
  eval_t                      y_hom_r;
  logic signed [MAP_BITS-1:0] w_r;
  logic                       w_good_r;

  always_ff @(posedge i_clk) begin
    x_r     <= hom_sum[0];
    y_hom_r <= hom_sum[1];
    w_r     <= MAP_BITS'(hom_sum[2]);
  end

  // The range check of W is registered beside W, because it fans out to
  // every bit of the reciprocal input.
  always_ff @(posedge i_clk) begin
    w_good_r <= (hom_sum[2] > 0) && (hom_sum[2][EVAL_BITS-1:MAP_BITS-1] == '0);
  end

  // ==========================================================================
  // Reciprocal of W
  // ==========================================================================
  // W outside (0, 2^47) fails here. A dummy input of one keeps the reciprocal
  // away from zero on those pixels.
  logic        [RECIP_IN_BITS-1:0]                 recip_in;
  logic                                            recip_valid;
  logic        [              1:0][RECIP_BITS-1:0] recip;
  logic        [              5:0]                 recip_p;
  xt_t                                             xt_r        [RECIP_AT+1:MUL_AT];
  xt_t                                             yt_r        [RECIP_AT+1:MUL_AT];
  logic signed [     MAP_BITS-1:0]                 w_d_r       [RECIP_AT+1:STAGES];
  logic                                            good_r      [RECIP_AT+1:MUL_AT];

  assign recip_in = w_good_r ? RECIP_IN_BITS'(w_r) : RECIP_IN_BITS'(1);

  fdb_recip #(
      .COPIES(2)
  ) u_recip (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(valid_r[RECIP_AT]),
      .i_x    (recip_in),
      .o_valid(recip_valid),
      .o_r    (recip),
      .o_p    (recip_p)
  );

  always_ff @(posedge i_clk) begin
    xt_r[RECIP_AT+1]   <= xt_t'(x_r >>> XT_SHIFT);
    yt_r[RECIP_AT+1]   <= xt_t'(y_hom_r >>> XT_SHIFT);
    w_d_r[RECIP_AT+1]  <= MAP_BITS'(w_r);
    good_r[RECIP_AT+1] <= w_good_r;
    for (int s = RECIP_AT + 2; s <= MUL_AT; s++) begin
      xt_r[s]   <= xt_r[s-1];
      yt_r[s]   <= yt_r[s-1];
      good_r[s] <= good_r[s-1];
    end
    for (int s = RECIP_AT + 2; s <= STAGES; s++) begin
      w_d_r[s] <= w_d_r[s-1];
    end
  end

  // ==========================================================================
  // Position products
  // ==========================================================================
  // rhu(P, p - 6) is taken as ((P >>> (p - 7)) + 1) >>> 1, so the rounding
  // add runs on the narrow shifted value.
  logic signed [            POS_PROD-1:0] u_prod;
  logic signed [            POS_PROD-1:0] v_prod;
  logic                                   p_good;
  logic                                   p_good_r  [MUL_AT+1:MUL_AT+2];
  logic        [$clog2(SHIFT_SPAN+1)-1:0] shift_amt;
  logic        [$clog2(SHIFT_SPAN+1)-1:0] shift_r   [MUL_AT+1:MUL_AT+2];

  assign p_good    = good_r[MUL_AT] && (int'(recip_p) >= W_MIN_MSB);
  assign shift_amt = p_good ? $bits(shift_amt)'(int'(recip_p) - W_MIN_MSB) : '0;

  fdb_mul #(
      .A_BITS(XT_BITS),
      .B_BITS(RECIP_OP),
      .P_BITS(POS_PROD),
      .LAT   (2)
  ) u_mul_u (
      .i_clk(i_clk),
      .i_a  (xt_r[MUL_AT]),
      .i_b  ({1'b0, recip[0]}),
      .o_p  (u_prod)
  );

  fdb_mul #(
      .A_BITS(XT_BITS),
      .B_BITS(RECIP_OP),
      .P_BITS(POS_PROD),
      .LAT   (2)
  ) u_mul_v (
      .i_clk(i_clk),
      .i_a  (yt_r[MUL_AT]),
      .i_b  ({1'b0, recip[1]}),
      .o_p  (v_prod)
  );

  always_ff @(posedge i_clk) begin
    p_good_r[MUL_AT+1] <= p_good;
    p_good_r[MUL_AT+2] <= p_good_r[MUL_AT+1];
    shift_r[MUL_AT+1]  <= shift_amt;
    shift_r[MUL_AT+2]  <= shift_r[MUL_AT+1];
  end

  // ==========================================================================
  // Rounding shift and range check
  // ==========================================================================
  // The shift and the rounding share a stage. Only the low bits of the
  // shifted value are incremented, and the range of (s + 1) >>> 1 is judged
  // on s itself, so no carry runs through the upper bits.
  function automatic logic [POS_BITS-1:0] round_low(input logic [POS_BITS:0] value);
    return POS_BITS'((value + 1'b1) >> 1);
  endfunction

  function automatic logic round_fits(input logic [ROUND_BITS-1:0] value);
    logic low_ones;
    low_ones = &value[POS_BITS-1:0];
    if (value[ROUND_BITS-1:POS_BITS] == '0) begin
      return !low_ones;
    end else if (value[ROUND_BITS-1:POS_BITS] == '1) begin
      return 1'b1;
    end
    return (value[ROUND_BITS-1:POS_BITS+1] == '1) && !value[POS_BITS] && low_ones;
  endfunction

  logic signed [ROUND_BITS-1:0] u_shift;
  logic signed [ROUND_BITS-1:0] v_shift;
  logic        [  POS_BITS-1:0] u_round;
  logic        [  POS_BITS-1:0] v_round;
  logic                         u_fits;
  logic                         v_fits;
  logic                         ok_r;
  pos_t                         u_r;
  pos_t                         v_r;
  logic                         u_guard_r;
  logic                         v_guard_r;

  assign u_shift = ROUND_BITS'((u_prod >>> SHIFT_MIN) >>> shift_r[MUL_AT+2]);
  assign v_shift = ROUND_BITS'((v_prod >>> SHIFT_MIN) >>> shift_r[MUL_AT+2]);
  assign u_round = round_low(u_shift[POS_BITS:0]);
  assign v_round = round_low(v_shift[POS_BITS:0]);
  assign u_fits  = round_fits(u_shift);
  assign v_fits  = round_fits(v_shift);

  always_ff @(posedge i_clk) begin
    ok_r <= p_good_r[MUL_AT+2] && u_fits && v_fits;
    u_r  <= u_round;
    v_r  <= v_round;
  end

  // The guard bit is the first bit that the rounding of u drops. The forward
  // warper needs it to round the target pixel from the product and not again
  // from u.
  always_ff @(posedge i_clk) begin
    u_guard_r <= u_shift[0];
    v_guard_r <= v_shift[0];
  end

  assign o_valid   = valid_r[STAGES];
  assign o_ok      = ok_r;
  assign o_u       = ok_r ? u_r : '0;
  assign o_v       = ok_r ? v_r : '0;
  assign o_u_guard = ok_r && u_guard_r;
  assign o_v_guard = ok_r && v_guard_r;
  assign o_w       = w_d_r[STAGES];
  assign o_code    = meta_r[STAGES].code;
  assign o_x       = meta_r[STAGES].x;
  assign o_y       = meta_r[STAGES].y;
  assign o_tag     = meta_r[STAGES].tag;

  // ==========================================================================
  // Assertions
  // ==========================================================================
`ifndef SYNTHESIS
  logic [X_BITS-1:0] last_x_r;
  logic              row_open_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      row_open_r <= 1'b0;
    end else if (pixel_in) begin
      row_open_r <= 1'b1;
    end
    if (pixel_in) begin
      last_x_r <= i_x;
    end
  end

  initial begin
    assert (STAGES == PROJ_LAT)
    else $error("pipeline depth differs from PROJ_LAT");
    assert (INDEX >= 0 && INDEX < 8)
    else $error("INDEX out of range");
    assert (ACC_BITS >= TERM_BITS)
    else $error("forward terms narrower than the code products");
  end

  a_x_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (pixel_in && !row_first) |-> (row_open_r && i_x == last_x_r + 1'b1))
  else $error("evaluator %0d: pixel out of order", INDEX);
  a_recip_aligned :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) recip_valid == valid_r[MUL_AT])
  else $error("evaluator %0d: reciprocal out of step", INDEX);

  if (MESH == 0) begin : g_row_check
    a_reseed_match :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (g_row.block_first && !row_first) |-> (g_row.step == g_row.seed_r))
    else $error("evaluator %0d: incremental terms differ from reseed at x %0d", INDEX, i_x);
    a_setup_done :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      row_first |-> !g_row.setup_pend_r && !(g_row.job_busy_r && !g_row.job_reseed_r)
                    && !(g_row.res_valid_r[0] && !g_row.res_reseed_r[0])
                    && !(g_row.res_valid_r[1] && !g_row.res_reseed_r[1]))
    else $error("evaluator %0d: row started before its setup finished", INDEX);
    a_reseed_done :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (g_row.block_first && !row_first) |->
        !g_row.reseed_pend_r && !(g_row.job_busy_r && g_row.job_reseed_r)
        && !(g_row.res_valid_r[0] && g_row.res_reseed_r[0])
        && !(g_row.res_valid_r[1] && g_row.res_reseed_r[1]))
    else $error("evaluator %0d: reseed job still running", INDEX);
    a_announce_free :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_row_valid |-> !g_row.setup_pend_r && !(g_row.job_busy_r && !g_row.job_reseed_r))
    else $error("evaluator %0d: row announced before the previous setup ended", INDEX);
    a_seed_idle :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) !i_seed_valid && !i_cell_first)
    else $error("evaluator %0d: seed given in forward use", INDEX);
  end else begin : g_mesh_check
    // A seed given after an announcement opens the announced row.
    logic announce_open_r;
    logic row_seed_r;

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        announce_open_r <= 1'b0;
        row_seed_r      <= 1'b0;
      end else begin
        if (i_row_valid) begin
          announce_open_r <= 1'b1;
        end else if (i_seed_valid) begin
          announce_open_r <= 1'b0;
        end
        if (i_seed_valid) begin
          row_seed_r <= announce_open_r;
        end
      end
    end

    a_row_cell :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) row_first |-> i_cell_first)
    else $error("evaluator %0d: row started inside a cell", INDEX);
    a_row_seed :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (pixel_in && i_cell_first) |-> (row_seed_r == row_first))
    else $error("evaluator %0d: seed and row announcement out of order at x %0d", INDEX, i_x);
  end
`endif

endmodule
