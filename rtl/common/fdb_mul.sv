// ============================================================================
// fdb_mul.sv : pipelined signed multiplier
// ============================================================================

module fdb_mul #(
    parameter int A_BITS = 18,
    parameter int B_BITS = 18,
    parameter int P_BITS = A_BITS + B_BITS,
    parameter int LAT    = (A_BITS > 18 || B_BITS > 18) ? 2 : 1
) (
    input  logic                     i_clk,
    input  logic signed [A_BITS-1:0] i_a,
    input  logic signed [B_BITS-1:0] i_b,
    output logic signed [P_BITS-1:0] o_p
);

  // From LAT 2 on, the first stage forms the radix-4 Booth rows of the
  // narrower operand and the first half of the levels of a carry-save tree.
  // The rest of the tree runs in front of the final add, which is done in
  // chunks, one chunk a stage, with as many chunks as LAT allows up to one
  // per 36 bits. A stage left over ends the tree in a stage of its own, and
  // any more are plain registers. All rows are taken modulo 2^P_BITS, which
  // is exact for the low P_BITS.

  localparam int M_BITS = (B_BITS <= A_BITS) ? B_BITS : A_BITS;
  localparam int X_BITS = (B_BITS <= A_BITS) ? A_BITS : B_BITS;
  localparam int M_EVEN = M_BITS + (M_BITS % 2);
  localparam int ROW_BITS = X_BITS + 1;
  localparam int BOOTH = M_EVEN / 2;
  localparam int ROWS = BOOTH + 2;
  localparam int LEVELS = tree_levels(ROWS);
  localparam int POOL = level_base(LEVELS) + 2;
  localparam int NEEDED = (P_BITS + 35) / 36;
  localparam int CUT = (LEVELS >= 2) ? LEVELS / 2 : LEVELS;
  localparam int CUT_ROWS = level_count(CUT);
  localparam int SPLIT = (LAT - 1 > NEEDED && CUT < LEVELS) ? 1 : 0;

  typedef logic [P_BITS-1:0] word_t;

  function automatic logic [P_BITS-1:0] sign_offset();
    logic [P_BITS-1:0] offset;
    offset = '0;
    for (int r = 0; r < BOOTH; r++) begin
      offset = offset - (P_BITS'(1) << (ROW_BITS - 1 + 2 * r));
    end
    return offset;
  endfunction

  function automatic int next_count(input int count);
    return (count / 3) * 2 + count % 3;
  endfunction

  function automatic int tree_levels(input int count);
    int levels;
    levels = 0;
    while (count > 2) begin
      count  = next_count(count);
      levels = levels + 1;
    end
    return levels;
  endfunction

  function automatic int level_count(input int level);
    int count;
    count = ROWS;
    for (int l = 0; l < level; l++) begin
      count = next_count(count);
    end
    return count;
  endfunction

  function automatic int level_base(input int level);
    int base;
    base = 0;
    for (int l = 0; l < level; l++) begin
      base = base + level_count(l);
    end
    return base;
  endfunction

  // ==========================================================================
  // Operand roles
  // ==========================================================================
  logic signed [M_BITS-1:0] mult;
  logic signed [X_BITS-1:0] cand;

  generate
    if (B_BITS <= A_BITS) begin : g_mult_b
      assign mult = i_b;
      assign cand = i_a;
    end else begin : g_mult_a
      assign mult = i_a;
      assign cand = i_b;
    end
  endgenerate

  // ==========================================================================
  // Booth rows
  // ==========================================================================
  // Rows are not sign extended, so that no sign bit fans out over the upper
  // columns of the tree. Each row holds its sign bit inverted, and the last
  // row takes off the offset that this adds. A negative row is the inverted
  // magnitude, and its +1 goes into the row before.
  logic  [    M_EVEN:0] mult_ext;
  logic  [ROW_BITS-1:0] cand_one;
  logic  [ROW_BITS-1:0] cand_two;
  logic  [ROW_BITS-1:0] magnitude;
  logic  [ROW_BITS-1:0] value;
  logic  [         2:0] window;
  word_t                rows      [ROWS];

  assign mult_ext = {M_EVEN'(mult), 1'b0};
  assign cand_one = ROW_BITS'(cand);
  assign cand_two = cand_one << 1;

  always_comb begin
    rows[BOOTH]   = '0;
    rows[BOOTH+1] = sign_offset();
    for (int r = 0; r < BOOTH; r++) begin
      window = mult_ext[2*r+:3];
      if (window[1] ^ window[0]) begin
        magnitude = cand_one;
      end else if ((window == 3'b100) || (window == 3'b011)) begin
        magnitude = cand_two;
      end else begin
        magnitude = '0;
      end
      value   = window[2] ? ~magnitude : magnitude;
      rows[r] = P_BITS'({~value[ROW_BITS-1], value[ROW_BITS-2:0]}) << (2 * r);
      if (2 * r < P_BITS) begin
        rows[BOOTH][2*r] = window[2];
      end
    end
  end

  // ==========================================================================
  // Carry-save tree
  // ==========================================================================
  // From LAT 2 on, the words of level CUT are registered. Where that is the
  // last level, the register holds the final sum and carry words.
  word_t pool       [POOL];
  word_t tree_sum;
  word_t tree_carry;

  generate
    if (LAT >= 2) begin : g_cut
      word_t cut_r[CUT_ROWS];

      always_ff @(posedge i_clk) begin
        for (int k = 0; k < CUT_ROWS; k++) begin
          cut_r[k] <= pool[level_base(CUT)+k];
        end
      end
    end

    for (genvar k = 0; k < ROWS; k++) begin : g_rows
      assign pool[k] = rows[k];
    end

    for (genvar l = 0; l < LEVELS; l++) begin : g_level
      localparam int IN = level_base(l);
      localparam int OUT = level_base(l + 1);
      localparam int COUNT = level_count(l);

      word_t words[COUNT];

      if (LAT >= 2 && l == CUT) begin : g_from_cut
        assign words = g_cut.cut_r;
      end else begin : g_from_pool
        for (genvar k = 0; k < COUNT; k++) begin : g_word
          assign words[k] = pool[IN+k];
        end
      end

      for (genvar g = 0; g < COUNT / 3; g++) begin : g_csa
        assign pool[OUT+2*g] = words[3*g] ^ words[3*g+1] ^ words[3*g+2];
        assign pool[OUT+2*g+1] = ((words[3*g] & words[3*g+1])
                                 | (words[3*g] & words[3*g+2])
                                 | (words[3*g+1] & words[3*g+2])) << 1;
      end

      for (genvar k = 0; k < COUNT % 3; k++) begin : g_pass
        assign pool[OUT+2*(COUNT/3)+k] = words[3*(COUNT/3)+k];
      end
    end

    if (LAT >= 2 && CUT == LEVELS) begin : g_end_cut
      assign tree_sum   = g_cut.cut_r[0];
      assign tree_carry = g_cut.cut_r[1];
    end else begin : g_end_pool
      assign tree_sum   = pool[POOL-2];
      assign tree_carry = pool[POOL-1];
    end
  endgenerate

  // ==========================================================================
  // Stages
  // ==========================================================================
  generate
    if (LAT == 1) begin : g_one
      localparam int FULL_BITS = A_BITS + B_BITS;

      logic signed [P_BITS-1:0] prod_r;

      always_ff @(posedge i_clk) begin
        prod_r <= P_BITS'(FULL_BITS'(i_a) * FULL_BITS'(i_b));
      end

      assign o_p = prod_r;
    end else begin : g_multi
      localparam int ADDS = LAT - 1 - SPLIT;
      localparam int CHUNKS = (ADDS < NEEDED) ? ADDS : NEEDED;
      localparam int CHUNK = (P_BITS + CHUNKS - 1) / CHUNKS;
      localparam int PAD = CHUNKS * CHUNK;

      // Entry 0 feeds the first add stage, entry k is the register of add
      // stage k.
      logic [PAD-1:0] sum_w    [  ADDS+1];
      logic [PAD-1:0] carry_w  [  ADDS+1];
      logic           cin_w    [  ADDS+1];
      logic [PAD-1:0] sum_r    [  1:ADDS];
      logic [PAD-1:0] carry_r  [  1:ADDS];
      logic           cin_r    [  1:ADDS];
      logic [CHUNK:0] chunk_sum[1:CHUNKS];

      if (SPLIT == 1) begin : g_end_reg
        logic [PAD-1:0] end_sum_r;
        logic [PAD-1:0] end_carry_r;

        always_ff @(posedge i_clk) begin
          end_sum_r   <= PAD'(tree_sum);
          end_carry_r <= PAD'(tree_carry);
        end

        assign sum_w[0]   = end_sum_r;
        assign carry_w[0] = end_carry_r;
      end else begin : g_end_wire
        assign sum_w[0]   = PAD'(tree_sum);
        assign carry_w[0] = PAD'(tree_carry);
      end

      assign cin_w[0] = 1'b0;

      for (genvar k = 1; k <= ADDS; k++) begin : g_link
        assign sum_w[k]   = sum_r[k];
        assign carry_w[k] = carry_r[k];
        assign cin_w[k]   = cin_r[k];
      end

      for (genvar k = 1; k <= CHUNKS; k++) begin : g_chunk
        fdb_add #(
            .WIDTH(CHUNK + 1)
        ) u_add (
            .i_a  ({1'b0, sum_w[k-1][(k-1)*CHUNK+:CHUNK]}),
            .i_b  ({1'b0, carry_w[k-1][(k-1)*CHUNK+:CHUNK]}),
            .i_cin(cin_w[k-1]),
            .o_sum(chunk_sum[k])
        );
      end

      always_ff @(posedge i_clk) begin
        for (int k = 1; k <= ADDS; k++) begin
          sum_r[k]   <= sum_w[k-1];
          carry_r[k] <= carry_w[k-1];
          cin_r[k]   <= cin_w[k-1];
          if (k <= CHUNKS) begin
            sum_r[k][(k-1)*CHUNK+:CHUNK] <= chunk_sum[k][CHUNK-1:0];
            cin_r[k]                     <= chunk_sum[k][CHUNK];
          end
        end
      end

      assign o_p = P_BITS'(sum_r[ADDS]);
    end
  endgenerate

  // ==========================================================================
  // Assertions
  // ==========================================================================
`ifndef SYNTHESIS
  initial begin
    assert (LAT >= 1)
    else $error("LAT must be at least 1");
    assert (!(A_BITS > 18 || B_BITS > 18) || LAT >= 2)
    else $error("a multiplier wider than 18 bits needs two stages");
  end
`endif

endmodule
