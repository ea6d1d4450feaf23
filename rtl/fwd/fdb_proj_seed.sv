// ============================================================================
// fdb_proj_seed.sv : mesh cell sums of the projective evaluator
// ============================================================================

module fdb_proj_seed
  import fdb_pkg::*;
#(
    parameter int INDEX    = 0,
    parameter int OUT_BITS = XT_BITS + XT_SHIFT + MAP_H1_XY_FRAC - MAP_XY_FRAC
) (
    input  logic                                i_clk,
    input  logic                                i_rst_n,
    input  map_entry_t [1:0][5:0]               i_col,
    input  map_entry_t [1:0][5:0]               i_row,
    input  map_entry_t [1:0][5:0]               i_const,
    input  logic                                i_seed_valid,
    input  mseed_t                              i_seed,
    input  logic                                i_valid,
    input  logic                                i_cell_first,
    output logic       [1:0][5:0][OUT_BITS-1:0] o_term
);

  // ==========================================================================
  // Widths
  // ==========================================================================
  // Every term is kept modulo 2^HOM_BITS, and the two increment terms of X
  // and Y modulo 2^WIDE_BITS, because their code product drops H1_SHIFT more
  // bits. The terms are handed out floored by MESH_FRAC to the scale of the
  // forward use, where the code products in fdb_proj take them.
  localparam int TERMS = 6;
  localparam int EVAL_BITS = XT_BITS + XT_SHIFT;
  localparam int H1_SHIFT = MAP_H1_XY_FRAC - MAP_XY_FRAC;
  localparam int HOM_BITS = EVAL_BITS + MESH_FRAC;
  localparam int WIDE_BITS = HOM_BITS + H1_SHIFT;
  localparam int JOB_LAT = 3;
  localparam int RESULT_AT = JOB_LAT + 1;
  localparam int TERM_BITS = $clog2(TERMS);

  typedef logic signed [WIDE_BITS-1:0] wide_t;

  // Phases run in this order, so that each row product adds onto the column
  // product of its term, formed TERMS products earlier.
  typedef enum logic [1:0] {
    PH_COL_X  = 2'd0,
    PH_COL_DX = 2'd1,
    PH_ROW_Y  = 2'd2,
    PH_ROW_DY = 2'd3
  } phase_e;

  typedef struct packed {
    logic                 valid;
    phase_e               phase;
    logic [TERM_BITS-1:0] term;
  } job_tag_t;

  function automatic int term_bits(input int term);
    return (term == 3 || term == 4) ? WIDE_BITS : HOM_BITS;
  endfunction

  function automatic logic to_step(input phase_e phase);
    return (phase == PH_COL_DX) || (phase == PH_ROW_DY);
  endfunction

  // ==========================================================================
  // Seed job sequencer
  // ==========================================================================
  // The job reads the entries of the last announced row from the cycle after
  // the seed until its last product issues. The sender must therefore give a
  // row's first seed a cycle or more after its announcement, and announce the
  // next row only after the row's last seed job has ended.
  mseed_t                 seed_r;
  logic                   job_busy_r;
  phase_e                 job_phase_r;
  logic   [TERM_BITS-1:0] job_term_r;
  logic                   job_last;

  assign job_last = (job_phase_r == PH_ROW_DY) && (int'(job_term_r) == TERMS - 1);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      job_busy_r  <= 1'b0;
      job_phase_r <= PH_COL_X;
      job_term_r  <= '0;
    end else if (i_seed_valid) begin
      job_busy_r  <= 1'b1;
      job_phase_r <= PH_COL_X;
      job_term_r  <= '0;
    end else if (job_busy_r) begin
      if (job_last) begin
        job_busy_r <= 1'b0;
      end
      if (int'(job_term_r) == TERMS - 1) begin
        job_phase_r <= phase_e'(job_phase_r + 1'b1);
        job_term_r  <= '0;
      end else begin
        job_term_r <= job_term_r + 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_seed_valid) begin
      seed_r <= i_seed;
    end
  end

  // ==========================================================================
  // Job tags
  // ==========================================================================
  job_tag_t tag_r[1:RESULT_AT];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int s = 1; s <= RESULT_AT; s++) begin
        tag_r[s].valid <= 1'b0;
      end
    end else begin
      tag_r[1].valid <= job_busy_r;
      for (int s = 2; s <= RESULT_AT; s++) begin
        tag_r[s].valid <= tag_r[s-1].valid;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    tag_r[1].phase <= job_phase_r;
    tag_r[1].term  <= job_term_r;
    for (int s = 2; s <= RESULT_AT; s++) begin
      tag_r[s].phase <= tag_r[s-1].phase;
      tag_r[s].term  <= tag_r[s-1].term;
    end
  end

  mpos_t issue_op;

  always_comb begin
    case (job_phase_r)
      PH_COL_X:  issue_op = seed_r.x;
      PH_COL_DX: issue_op = seed_r.dx;
      PH_ROW_Y:  issue_op = seed_r.y;
      default:   issue_op = seed_r.dy;
    endcase
  end

  // ==========================================================================
  // Seed multipliers and cell sums, one set per strip parity
  // ==========================================================================
  // Both multipliers take the same seed in lockstep with the coefficients
  // of their own strip, so two strips cost no more cycles than one. Term j
  // is row j of H0 for j < 3 and row j-3 of H1 otherwise. The running terms
  // load the sums at a cell's first pixel and add the step otherwise.
  wide_t [1:0][TERMS-1:0] term_acc;

  for (genvar strip = 0; strip < 2; strip++) begin : g_strip
    map_entry_t             issue_coef;
    map_entry_t             coef_r;
    (* keep *)mpos_t                  op_r;
    wide_t                  job_prod;
    wide_t                  job_sum;
    wide_t                  addend_r;
    wide_t      [TERMS-1:0] sum_part;
    wide_t      [TERMS-1:0] step_part;

    always_comb begin
      issue_coef = '0;
      for (int j = 0; j < TERMS; j++) begin
        if (int'(job_term_r) == j) begin
          issue_coef = job_phase_r[1] ? i_row[strip][j] : i_col[strip][j];
        end
      end
    end

    // Each multiplier takes the seed from a register of its own. One register
    // for both let synthesis share their Booth encoders, whose select nets
    // then missed the clock in the whole layout build.
    always_ff @(posedge i_clk) begin
      op_r   <= issue_op;
      coef_r <= issue_coef;
    end

    fdb_mul #(
        .A_BITS(MPOS_BITS),
        .B_BITS(MAP_BITS),
        .P_BITS(WIDE_BITS),
        .LAT   (JOB_LAT)
    ) u_mul_job (
        .i_clk(i_clk),
        .i_a  (op_r),
        .i_b  (coef_r),
        .o_p  (job_prod)
    );

    // Addend, chosen a cycle ahead of the add
    always_ff @(posedge i_clk) begin
      addend_r <= '0;
      for (int j = 0; j < TERMS; j++) begin
        if (int'(tag_r[RESULT_AT-1].term) == j) begin
          case (tag_r[RESULT_AT-1].phase)
            PH_COL_X:  addend_r <= wide_t'(i_const[strip][j]) <<< MESH_FRAC;
            PH_ROW_Y:  addend_r <= sum_part[j];
            PH_ROW_DY: addend_r <= step_part[j];
            default:   addend_r <= '0;
          endcase
        end
      end
    end

    fdb_add #(
        .WIDTH(WIDE_BITS)
    ) u_add_job (
        .i_a  (job_prod),
        .i_b  (addend_r),
        .i_cin(1'b0),
        .o_sum(job_sum)
    );

    for (genvar j = 0; j < TERMS; j++) begin : g_term
      localparam int BITS = term_bits(j);

      logic signed [BITS-1:0] sum_next_r;
      logic signed [BITS-1:0] step_next_r;
      logic signed [BITS-1:0] step_r;
      logic signed [BITS-1:0] acc_r;
      logic signed [BITS-1:0] acc_step;

      always_ff @(posedge i_clk) begin
        if (tag_r[RESULT_AT].valid && int'(tag_r[RESULT_AT].term) == j) begin
          if (to_step(tag_r[RESULT_AT].phase)) begin
            step_next_r <= BITS'(job_sum);
          end else begin
            sum_next_r <= BITS'(job_sum);
          end
        end
      end

      fdb_add #(
          .WIDTH(BITS)
      ) u_add_step (
          .i_a  (acc_r),
          .i_b  (step_r),
          .i_cin(1'b0),
          .o_sum(acc_step)
      );

      always_ff @(posedge i_clk) begin
        if (i_valid) begin
          acc_r <= i_cell_first ? sum_next_r : acc_step;
          if (i_cell_first) begin
            step_r <= step_next_r;
          end
        end
      end

      assign sum_part[j]        = wide_t'(sum_next_r);
      assign step_part[j]       = wide_t'(step_next_r);
      assign term_acc[strip][j] = wide_t'(acc_r);
    end
  end

  // ==========================================================================
  // Floored terms
  // ==========================================================================
  for (genvar strip = 0; strip < 2; strip++) begin : g_floor
    for (genvar j = 0; j < TERMS; j++) begin : g_term
      assign o_term[strip][j] = OUT_BITS'(term_acc[strip][j] >>> MESH_FRAC);
    end
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================
`ifndef SYNTHESIS
  logic                        seed_fresh_r;
  logic                        job_active;
  mseed_t                      check_seed_r;
  map_entry_t [1:0][TERMS-1:0] check_col_r;
  map_entry_t [1:0][TERMS-1:0] check_row_r;
  map_entry_t [1:0][TERMS-1:0] check_const_r;
  logic                        job_first;

  function automatic wide_t direct(input map_entry_t col, input map_entry_t row, input wide_t add,
                                   input mpos_t a, input mpos_t b);
    return wide_t'(col) * wide_t'(a) + wide_t'(row) * wide_t'(b) + add;
  endfunction

  assign job_first = job_busy_r && (job_phase_r == PH_COL_X) && (job_term_r == '0);
  assign job_active = job_busy_r || tag_r[1].valid || tag_r[2].valid || tag_r[3].valid
                      || tag_r[4].valid;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      seed_fresh_r <= 1'b0;
    end else if (i_seed_valid) begin
      seed_fresh_r <= 1'b1;
    end else if (i_valid && i_cell_first) begin
      seed_fresh_r <= 1'b0;
    end
    if (job_first) begin
      check_seed_r  <= seed_r;
      check_col_r   <= i_col;
      check_row_r   <= i_row;
      check_const_r <= i_const;
    end
  end

  initial begin
    assert (RESULT_AT == 4)
    else $error("seed job latency changed, recheck PROJ_CELL_SETUP");
    assert (1 + 4 * TERMS + RESULT_AT <= PROJ_CELL_SETUP)
    else $error("seed job longer than PROJ_CELL_SETUP");
    assert (OUT_BITS >= EVAL_BITS + H1_SHIFT && OUT_BITS <= WIDE_BITS - MESH_FRAC)
    else $error("floored terms too narrow for the code products");
  end

  a_seed_spacing :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_seed_valid |-> !job_active && (!seed_fresh_r || (i_valid && i_cell_first)))
  else $error("evaluator %0d: seed given before the previous cell started", INDEX);
  a_cell_on_time :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (i_valid && i_cell_first) |-> seed_fresh_r && !job_active)
  else $error("evaluator %0d: cell started before its seed was applied", INDEX);
  a_map_steady :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (job_busy_r && !job_first) |-> $stable(
      i_col
  ) && $stable(
      i_row
  ) && $stable(
      i_const
  ))
  else $error("evaluator %0d: row announced while a seed job reads the map", INDEX);

  for (genvar strip = 0; strip < 2; strip++) begin : g_check
    for (genvar j = 0; j < TERMS; j++) begin : g_term
      localparam int BITS = term_bits(j);

      a_cell_sums :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
        (i_valid && i_cell_first) |->
          (g_strip[strip].g_term[j].sum_next_r == BITS'(direct(
          check_col_r[strip][j],
          check_row_r[strip][j],
          wide_t'(check_const_r[strip][j]) <<< MESH_FRAC,
          check_seed_r.x,
          check_seed_r.y
      ))) && (g_strip[strip].g_term[j].step_next_r == BITS'(direct(
          check_col_r[strip][j], check_row_r[strip][j], '0, check_seed_r.dx, check_seed_r.dy
      ))))
      else
        $error(
            "evaluator %0d: strip %0d cell sums of term %0d differ from the last seed",
            INDEX,
            strip,
            j
        );
    end
  end
`endif

endmodule
