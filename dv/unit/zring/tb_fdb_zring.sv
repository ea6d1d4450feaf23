// ============================================================================
// tb_fdb_zring.sv : filtered depth ring unit testbench
// ============================================================================

module tb_fdb_zring;
  import fdb_pkg::*;

  localparam int LAG = 4;
  localparam int HISTORY = 8;

  // The code of an enable driven at one edge is sampled ZRING_LAT + 1 edges later.
  localparam int READ_DELAY = ZRING_LAT + 1;

  // ==========================================================================
  // Clock, reset and checks
  // ==========================================================================
  logic   clk;
  logic   rst_n;
  int     fails;
  int     checks;
  longint cycle;

  initial begin
    clk   = 1'b0;
    rst_n = 1'b0;
    forever #1 clk = ~clk;
  end

  task automatic check(input bit condition, input string message);
    checks++;
    if (!condition) begin
      fails++;
      if (fails <= 20) begin
        $display("FAIL cycle %0d: %s", cycle, message);
      end
    end
  endtask

  function automatic int pick(int lo, int hi);
    return lo + int'($urandom % 32'(hi - lo + 1));
  endfunction

  // Code and tag of pixel x of running row r, independent of the slot it lands in
  function automatic entry_t entry_of(longint row, int x);
    logic [63:0] h;
    h = 64'(row) * 64'h9E37_79B9_7F4A_7C15 + 64'(x) * 64'hC2B2_AE3D_27D4_EB4F;
    h = h ^ (h >> 31);
    h = h * 64'hBF58_476D_1CE4_E5B9;
    return entry_t'(h >> 40);
  endfunction

  // ==========================================================================
  // Device under test
  // ==========================================================================
  logic                   wr_valid;
  logic                   wr_ready;
  code_t                  wr_code;
  logic                   wr_tag;
  logic                   wr_last;
  logic  [  ROW_BITS-1:0] rows;
  logic  [  DIM_BITS-1:0] cols;
  logic  [  ROW_BITS-1:0] release_row;
  logic                   rd_en;
  logic  [ZSLOT_BITS-1:0] rd_slot;
  logic  [    X_BITS-1:0] rd_x;
  code_t                  rd_code;
  logic                   rd_tag;
  logic                   busy;

  fdb_zring #(
      .INDEX(3)
  ) u_dut (
      .i_clk     (clk),
      .i_rst_n   (rst_n),
      .i_wr_valid(wr_valid),
      .o_wr_ready(wr_ready),
      .i_wr_code (wr_code),
      .i_wr_tag  (wr_tag),
      .i_wr_last (wr_last),
      .o_rows    (rows),
      .o_cols    (cols),
      .i_release (release_row),
      .i_rd_en   (rd_en),
      .i_rd_slot (rd_slot),
      .i_rd_x    (rd_x),
      .o_rd_code (rd_code),
      .o_rd_tag  (rd_tag),
      .o_busy    (busy)
  );

  // ==========================================================================
  // Session settings
  // ==========================================================================
  int     valid_pct;
  int     read_pct;
  int     release_pct;  // per 10000 cycles
  int     ahead_pct;  // of the release steps
  int     width_max;
  longint rows_goal;
  bit     release_hold;
  bit     release_all;
  longint release_jump;

  // ==========================================================================
  // Writer
  // ==========================================================================
  // Frames of random width follow one another; rows keep one running number.
  int     row_width                          [longint];
  longint w_row;
  int     w_x;
  int     w_width;
  int     w_frame_left;
  longint complete;
  longint complete_at                        [HISTORY];
  longint writes;
  longint stalls;

  function automatic int draw_width();
    return 64 * pick(1, width_max / 64);
  endfunction

  task automatic drive_code();
    entry_t entry;
    entry = entry_of(w_row, w_x);
    wr_code <= entry.code;
    wr_tag  <= entry.tag;
    wr_last <= (w_x == w_width - 1);
  endtask

  // ==========================================================================
  // Reader
  // ==========================================================================
  longint release_at    [   HISTORY];
  bit     rd_pending    [READ_DELAY];
  longint rd_row        [READ_DELAY];
  int     rd_col        [READ_DELAY];
  longint reads;
  longint partial_reads;
  longint held_max;
  longint release_ahead;
  bit     in_reset;

  always @(posedge clk) begin
    cycle++;
    if (!rst_n) begin
      if (in_reset) begin
        check(!wr_ready, "ready during reset");
      end
      in_reset = 1'b1;
      row_width.delete();
      w_row        = 0;
      w_x          = 0;
      w_width      = draw_width();
      w_frame_left = pick(1, 3 * ZROWS);
      complete     = 0;
      for (int i = 0; i < HISTORY; i++) begin
        complete_at[i] = 0;
        release_at[i]  = 0;
      end
      for (int i = 0; i < READ_DELAY; i++) begin
        rd_pending[i] = 1'b0;
      end
      row_width[0] = w_width;
      wr_valid    <= 1'b0;
      rd_en       <= 1'b0;
      release_row <= '0;
      drive_code();
    end else begin
      longint rows_now;
      longint release_now;
      longint held;
      longint release_next;
      in_reset    = 1'b0;
      rows_now    = longint'(rows);
      release_now = longint'(release_row);

      // Row count: no row before its last code, every row within LAG cycles
      check(rows_now <= complete, $sformatf(
            "rows %0d before %0d rows were complete", rows_now, complete));
      check(rows_now >= complete_at[LAG-1], $sformatf(
            "rows %0d more than %0d cycles behind %0d complete rows",
            rows_now,
            LAG,
            complete_at[LAG-1]
            ));
      // Columns of the row in progress: whole words, never ahead of the writer
      check(int'(cols) % WORD_PIX == 0, $sformatf("columns %0d not a whole word", cols));
      if (rows_now == w_row) begin
        check(int'(cols) <= w_x, $sformatf("columns %0d ahead of %0d codes written", cols, w_x));
      end else if (row_width.exists(rows_now)) begin
        check(int'(cols) < row_width[rows_now], $sformatf("columns %0d of a complete row", cols));
      end

      held = rows_now - release_now;
      if (held > held_max) begin
        held_max = held;
      end
      check(held <= longint'(ZROWS), $sformatf("%0d rows held beyond the release", held));
      if (held > 0 && release_at[LAG-1] == release_now) begin
        check(busy, "not busy while rows are held");
      end

      // Read data
      if (rd_pending[READ_DELAY-1]) begin
        entry_t written;
        written = entry_of(rd_row[READ_DELAY-1], rd_col[READ_DELAY-1]);
        check(rd_code == written.code && rd_tag == written.tag, $sformatf(
              "row %0d x %0d read %0d tag %0d, expected %0d tag %0d",
              rd_row[READ_DELAY-1],
              rd_col[READ_DELAY-1],
              rd_code,
              rd_tag,
              written.code,
              written.tag
              ));
      end
      for (int i = READ_DELAY - 1; i > 0; i--) begin
        rd_pending[i] = rd_pending[i-1];
        rd_row[i]     = rd_row[i-1];
        rd_col[i]     = rd_col[i-1];
      end
      rd_pending[0] = 1'b0;

      // Writer handshake and the slot rule
      if (wr_valid && wr_ready) begin
        check(w_row < release_now + longint'(ZROWS), $sformatf(
              "row %0d accepted with release %0d", w_row, release_now));
        writes++;
        w_x++;
        if (w_x == w_width) begin
          w_x = 0;
          w_row++;
          complete = w_row;
          w_frame_left--;
          if (w_frame_left == 0) begin
            w_width      = draw_width();
            w_frame_left = pick(1, 3 * ZROWS);
          end
          row_width[w_row] = w_width;
        end
      end else if (wr_valid) begin
        stalls++;
        // The ring may see a release a few cycles late, never later
        check(w_row >= release_at[LAG-1] + longint'(ZROWS), $sformatf(
              "row %0d refused with release %0d", w_row, release_at[LAG-1]));
      end
      if (!(wr_valid && !wr_ready)) begin
        wr_valid <= (w_row < rows_goal) && (pick(0, 99) < valid_pct);
        drive_code();
      end

      // Releases move forward, now and then past the rows written. Reads
      // driven with a release are of rows at or after it.
      release_next = release_now;
      if (release_jump > release_now) begin
        release_row <= ROW_BITS'(release_jump);
        release_next = release_jump;
        release_jump = 0;
      end else if (release_all && rows_now > release_now) begin
        release_row <= ROW_BITS'(rows_now);
        release_next = rows_now;
      end else if (!release_hold && !release_all && pick(0, 9999) < release_pct) begin
        longint next;
        next = release_now;
        if (pick(0, 99) < ahead_pct && rows_now >= release_now) begin
          next = release_now + longint'(pick(1, 2 * ZROWS));
          release_ahead++;
        end else if (rows_now > release_now) begin
          next = release_now + longint'(pick(0, int'(rows_now - release_now)));
        end
        if (next < release_now) begin
          next = release_now;
        end
        release_row <= ROW_BITS'(next);
        release_next = next;
      end

      // Reads of held complete rows, and of the written columns of the row in
      // progress
      rd_en <= 1'b0;
      if (rows_now >= release_next && cols != '0 && pick(0, 99) < read_pct / 4) begin
        int x;
        x = pick(0, int'(cols) - 1);
        rd_en   <= 1'b1;
        rd_slot <= ZSLOT_BITS'(rows_now % longint'(ZROWS));
        rd_x    <= X_BITS'(x);
        rd_pending[0] = 1'b1;
        rd_row[0]     = rows_now;
        rd_col[0]     = x;
        reads++;
        partial_reads++;
      end else if (rows_now > release_next && pick(0, 99) < read_pct) begin
        longint row;
        int     x;
        row = (pick(0, 3) == 0) ? rows_now - 1 :
            release_next + longint'(pick(0, int'(rows_now - release_next - 1)));
        x = pick(0, int'(row_width[row]) - 1);
        rd_en   <= 1'b1;
        rd_slot <= ZSLOT_BITS'(row % longint'(ZROWS));
        rd_x    <= X_BITS'(x);
        rd_pending[0] = 1'b1;
        rd_row[0]     = row;
        rd_col[0]     = x;
        reads++;
      end

      for (int i = HISTORY - 1; i > 0; i--) begin
        complete_at[i] = complete_at[i-1];
        release_at[i]  = release_at[i-1];
      end
      complete_at[0] = complete;
      release_at[0]  = release_now;
    end
  end

  // ==========================================================================
  // Sessions
  // ==========================================================================
  task automatic settings(input int valid, input int read, input int advance, input int ahead,
                          input int width);
    valid_pct    = valid;
    read_pct     = read;
    release_pct  = advance;
    ahead_pct    = ahead;
    width_max    = width;
    release_hold = 1'b0;
    release_all  = 1'b0;
    release_jump = 0;
  endtask

  task automatic start_session(input longint goal);
    @(negedge clk);
    rst_n = 1'b0;
    rows_goal = goal;
    writes = 0;
    stalls = 0;
    reads = 0;
    partial_reads = 0;
    held_max = 0;
    release_ahead = 0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
  endtask

  // Runs until every row is written and released, then checks idle.
  task automatic finish_session(input string name, input longint limit);
    longint start;
    start = cycle;
    while (complete < rows_goal && cycle - start < limit) begin
      @(posedge clk);
    end
    check(complete == rows_goal, $sformatf("%s: %0d of %0d rows written", name, complete, rows_goal
          ));
    release_all = 1'b1;
    repeat (LAG + 4) @(posedge clk);
    check(longint'(rows) == rows_goal, $sformatf("%s: rows %0d, expected %0d", name, rows, rows_goal
          ));
    check(!busy, $sformatf("%s: busy with every row written and released", name));
    $display(
        "zring: %s: %0d rows, %0d codes, %0d stalls, %0d reads (%0d of rows in progress), %0d held at most, %0d releases ahead",
        name, complete, writes, stalls, reads, partial_reads, held_max, release_ahead);
  endtask

  int seed;

  initial begin
    if (!$value$plusargs("seed=%d", seed)) begin
      seed = 1;
    end
    void'($urandom(seed));
    fails  = 0;
    checks = 0;
    cycle  = 0;
    settings(70, 60, 20, 0, 256);
    rows_goal = 0;

    // Random stalls, reads and releases, narrow frames
    settings(70, 60, 10, 5, (MAX_WIDTH < 256) ? MAX_WIDTH : 256);
    start_session(longint'(6 * ZROWS + 5));
    wait (complete >= longint'(2 * ZROWS));
    release_hold = 1'b1;
    wait (stalls > 100 || complete >= rows_goal);
    release_hold = 1'b0;
    finish_session("random", 2000000);
    check(release_ahead > 0, "random: no release past the rows written");
    check(partial_reads > 0, "random: no read of a row in progress");
    check(stalls > 0, "random: writer never stalled");

    // Releases held back until the ring is full, then one past the rows
    settings(100, 30, 0, 0, 64);
    start_session(longint'(3 * ZROWS));
    release_hold = 1'b1;
    repeat (70 * (ZROWS + 4)) @(posedge clk);
    check(held_max == longint'(ZROWS), $sformatf(
          "full ring: %0d rows held, expected %0d", held_max, ZROWS));
    check(longint'(rows) == longint'(ZROWS), $sformatf(
          "full ring: rows %0d, expected %0d", rows, ZROWS));
    release_jump = 2 * ZROWS + 3;
    release_hold = 1'b0;
    finish_session("full ring", 2000000);

    // Whole rows of the widest frame
    settings(90, 80, 20, 5, MAX_WIDTH);
    start_session(longint'(2 * ZROWS + 1));
    finish_session("wide", 4000000);

    // Reset in mid-traffic, then a session from the first cycle after it
    settings(80, 60, 20, 5, 128);
    start_session(longint'(4 * ZROWS));
    repeat (pick(200, 2000)) @(posedge clk);
    check(complete > 0, "reset: nothing written before the reset");
    settings(100, 60, 20, 5, 128);
    start_session(longint'(ZROWS) + 2);
    finish_session("after reset", 2000000);

    $display("zring: %0d passed, %0d failed", checks - fails, fails);
    if (fails != 0) begin
      $fatal(1, "zring: test failed");
    end
    $finish;
  end

endmodule
