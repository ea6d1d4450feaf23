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

  // From LAT 2 on, the first stage reduces the radix-4 Booth rows of the
  // narrower operand to a sum and a carry word without propagating any carry.
  // The next stages add the two in chunks, one chunk a stage, with as many
  // chunks as LAT allows up to one per 36 bits. A stage left over splits the
  // tree, and any more are plain registers. All rows are taken modulo
  // 2^P_BITS, which is exact for the low P_BITS.

  localparam int M_BITS   = (B_BITS <= A_BITS) ? B_BITS : A_BITS;
  localparam int X_BITS   = (B_BITS <= A_BITS) ? A_BITS : B_BITS;
  localparam int M_EVEN   = M_BITS + (M_BITS % 2);
  localparam int ROW_BITS = X_BITS + 1;
  localparam int BOOTH    = M_EVEN / 2;
  localparam int ROWS     = BOOTH + 2;
  localparam int LEVELS   = tree_levels(ROWS);
  localparam int POOL     = level_base(LEVELS) + 2;
  localparam int NEEDED   = (P_BITS + 35) / 36;
  localparam int SPLIT    = (LAT - 1 > NEEDED && LEVELS >= 2) ? 1 : 0;
  localparam int MIDDLE   = LEVELS / 2;
  localparam int MID_ROWS = level_count(MIDDLE);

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
  // Where LAT leaves a stage beyond those of the final add, the words of the
  // middle level are registered and the tree ends in the next stage.
  word_t pool[POOL];

  generate
    if (SPLIT == 1) begin : g_mid
      word_t mid_r[MID_ROWS];

      always_ff @(posedge i_clk) begin
        for (int k = 0; k < MID_ROWS; k++) begin
          mid_r[k] <= pool[level_base(MIDDLE)+k];
        end
      end
    end

    for (genvar k = 0; k < ROWS; k++) begin : g_rows
      assign pool[k] = rows[k];
    end

    for (genvar l = 0; l < LEVELS; l++) begin : g_level
      localparam int IN    = level_base(l);
      localparam int OUT   = level_base(l + 1);
      localparam int COUNT = level_count(l);

      word_t words[COUNT];

      if (SPLIT == 1 && l == MIDDLE) begin : g_from_mid
        assign words = g_mid.mid_r;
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
      localparam int ADDS   = LAT - SPLIT;
      localparam int CHUNKS = (ADDS - 1 < NEEDED) ? ADDS - 1 : NEEDED;
      localparam int CHUNK  = (P_BITS + CHUNKS - 1) / CHUNKS;
      localparam int PAD    = CHUNKS * CHUNK;

      logic [PAD-1:0] sum_r  [ADDS];
      logic [PAD-1:0] carry_r[ADDS];
      logic           cin_r  [ADDS];

      always_ff @(posedge i_clk) begin
        sum_r[0]   <= PAD'(pool[POOL-2]);
        carry_r[0] <= PAD'(pool[POOL-1]);
        cin_r[0]   <= 1'b0;
        for (int k = 1; k < ADDS; k++) begin
          sum_r[k]   <= sum_r[k-1];
          carry_r[k] <= carry_r[k-1];
          cin_r[k]   <= cin_r[k-1];
          if (k <= CHUNKS) begin
            {cin_r[k], sum_r[k][(k-1)*CHUNK+:CHUNK]} <=
                (CHUNK + 1)'(sum_r[k-1][(k-1)*CHUNK+:CHUNK])
                + (CHUNK + 1)'(carry_r[k-1][(k-1)*CHUNK+:CHUNK])
                + (CHUNK + 1)'(cin_r[k-1]);
          end
        end
      end

      assign o_p = P_BITS'(sum_r[ADDS-1]);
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
