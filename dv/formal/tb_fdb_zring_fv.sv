// ============================================================================
// tb_fdb_zring_fv.sv : random rows and releases under the ring checks
// ============================================================================

module tb_fdb_zring_fv;
  import fdb_pkg::*;

  localparam int CYCLES = 400_000;

  logic                   clk;
  logic                   rst_n;
  logic                   wr_valid;
  code_t                  wr_code;
  logic                   wr_tag;
  logic                   wr_last;
  logic  [  ROW_BITS-1:0] release_row;
  logic                   rd_en;
  logic  [ZSLOT_BITS-1:0] rd_slot;
  logic  [    X_BITS-1:0] rd_x;
  logic  [ZSLOT_BITS-1:0] slot;
  logic  [  ROW_BITS-1:0] watch_row;
  logic  [    X_BITS-1:0] watch_column;

  // Tags come from a stream of their own, so the other draws keep their order
  int                     tag_seed = 7;

  fdb_zring_fv u_fv (
      .i_clk     (clk),
      .i_rst_n   (rst_n),
      .i_wr_valid(wr_valid),
      .i_wr_code (wr_code),
      .i_wr_tag  (wr_tag),
      .i_wr_last (wr_last),
      .i_release (release_row),
      .i_rd_en   (rd_en),
      .i_rd_slot (rd_slot),
      .i_rd_x    (rd_x),
      .i_slot    (slot),
      .i_row     (watch_row),
      .i_column  (watch_column)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  // ==========================================================================
  // Stimulus
  // ==========================================================================
  // The writer draws a width in words for each row. The reader releases up
  // to the rows complete in the ring, and now and then runs ahead of them by
  // up to a frame, as at the end of a frame whose rows it did not need. It
  // also releases rows while the ring holds the writer back, so that rows
  // are overwritten right after their release.
  int                  resets;
  int                  rows;
  int                  overwrites;
  int                  close_overwrites;
  int                  write_weight;
  int                  release_weight;
  int                  row_words;
  int                  wide;
  int                  reads;
  int                  checks;
  int                  progress_checks;
  logic                stalled;

  int                  read_weight;
  int                  complete;
  int                  readable;
  int                  read_width;
  int                  row_width        [ZROWS];
  logic [        31:0] read_draw;
  logic [        31:0] column_draw;
  logic [ROW_BITS-1:0] held;
  logic [ROW_BITS-1:0] watch_at;
  logic [ROW_BITS-1:0] read_row;
  logic [ROW_BITS-1:0] jump;

  initial begin
    resets           = 0;
    rows             = 0;
    overwrites       = 0;
    close_overwrites = 0;
    write_weight     = 50;
    release_weight   = 20;
    row_words        = 1;
    wide             = 8;
    reads            = 0;
    checks           = 0;
    progress_checks  = 0;
    read_weight      = 30;
    row_width        = '{default: 0};
    rst_n            = 1'b0;
    wr_valid         = 1'b0;
    wr_code          = '0;
    wr_tag           = 1'b0;
    wr_last          = 1'b0;
    release_row      = '0;
    rd_en            = 1'b0;
    rd_slot          = '0;
    rd_x             = '0;
    slot             = '0;
    watch_row        = '0;
    watch_column     = '0;

    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      @(negedge clk);
      if (cycle < 2 || $urandom_range(0, 19_999) == 0) begin
        rst_n          = 1'b0;
        resets         = resets + 1;
        write_weight   = $urandom_range(20, 100);
        release_weight = $urandom_range(0, 20);
        wide           = $urandom_range(1, (WORDS_PER_ROW < 8) ? WORDS_PER_ROW : 8);
        slot           = ZSLOT_BITS'($urandom_range(0, ZROWS - 1));
        release_row    = '0;
        // Every fourth session releases only when the writer stalls, so that
        // the ring stays full and rows are overwritten right after release.
        if (resets % 4 == 0) begin
          release_weight = 0;
        end
      end else begin
        rst_n   = 1'b1;
        stalled = wr_valid && !u_fv.wr_ready;
        if (($urandom_range(
                0, 999
            ) < release_weight || (stalled && $urandom_range(
                0, 3
            ) == 0)) && $signed(
                u_fv.u_dut.rows_r - release_row
            ) > 0) begin
          release_row = release_row + 1'b1;
        end else if ($urandom_range(0, 1999) == 0) begin
          // Jumps start only at or behind the rows written. On wide rows the
          // writer is slow, and jumps from ahead left it ever further behind.
          jump = ROW_BITS'($urandom_range(1, 2 * ZROWS));
          if ($signed(u_fv.u_dut.rows_r - release_row) >= 0) begin
            release_row = release_row + jump;
          end
        end
      end

      if (!wr_valid || u_fv.wr_ready) begin
        if (u_fv.lane_r == '0 && u_fv.word_r == '0) begin
          row_words = ($urandom_range(0, 49) == 0) ? WORDS_PER_ROW : $urandom_range(1, wide);
        end
        wr_valid = $urandom_range(0, 99) < write_weight;
        wr_code  = code_t'($urandom);
        wr_tag   = 1'($random(tag_seed));
      end
      wr_last = u_fv.lane_r == '1 && int'(u_fv.word_r) == row_words - 1;

      // Reads name a held row and a column below its width, or below the
      // written columns of the row in progress. A third of them take the
      // watched row, and while that row is in progress its written column is
      // read in every cycle, the first one included. The choices take two
      // random words in every cycle, so the writer's draws do not depend on
      // them.
      read_draw = $urandom;
      column_draw = $urandom;
      if (!rst_n) begin
        read_weight  = int'(read_draw % 61);
        watch_row    = ROW_BITS'((read_draw >> 8) % (4 * ZROWS + 1));
        watch_column = X_BITS'(column_draw % (wide * WORD_PIX));
      end

      held     = u_fv.rows - release_row;
      complete = held[ROW_BITS-1] ? 0 : int'(held);
      readable = complete + int'(!held[ROW_BITS-1] && u_fv.cols != '0);
      watch_at = watch_row - release_row;
      read_row = release_row + ROW_BITS'((readable > 0) ? (read_draw >> 16) % readable : 0);
      if (!watch_at[ROW_BITS-1] && int'(watch_at) < readable
          && (watch_row == u_fv.rows || (read_draw >> 8) % 3 == 0)) begin
        read_row = watch_row;
      end

      read_width = (read_row == u_fv.rows) ? int'(u_fv.cols) : row_width[read_row%ZROWS];
      rd_en = rst_n && readable > 0 && read_width > 0 && read_draw % 100 < read_weight;
      rd_slot = ZSLOT_BITS'(read_row % ZROWS);
      rd_x = X_BITS'((read_width > 0) ? column_draw % read_width : 0);
      if (read_row == watch_row && int'(watch_column) < read_width) begin
        if (read_row == u_fv.rows) begin
          rd_en = rst_n;
          rd_x  = watch_column;
        end else if (column_draw[31]) begin
          rd_x = watch_column;
        end
      end
    end

    if (overwrites == 0 || close_overwrites == 0) begin
      $error("ring sim: watched slot never overwritten next to the release");
    end
    if (checks == 0 || progress_checks == 0) begin
      $error("ring sim: watched code never read from a complete row and from the row in progress");
    end
    $display(
        "ring sim: %0d cycles, %0d resets, %0d rows, %0d overwrites, %0d of the row just released",
        CYCLES, resets, rows, overwrites, close_overwrites,
        ", %0d reads, %0d of the watched code, %0d of them in the row in progress", reads, checks,
        progress_checks);
    $finish;
  end

  // ==========================================================================
  // Counts
  // ==========================================================================
  always @(posedge clk) begin
    if (rst_n && u_fv.fire && wr_last) begin
      rows <= rows + 1;
      row_width[u_fv.slot_r] <= (int'(u_fv.word_r) + 1) * WORD_PIX;
    end
    if (rd_en) begin
      reads <= reads + 1;
    end
    if (u_fv.read_watched) begin
      checks <= checks + 1;
      if (u_fv.code_behind == '0) begin
        progress_checks <= progress_checks + 1;
      end
    end
    if (rst_n && u_fv.watch_write && u_fv.stored_r && u_fv.stored_row_r != u_fv.wrow_r) begin
      overwrites <= overwrites + 1;
      if (u_fv.stored_row_r + 1'b1 == release_row) begin
        close_overwrites <= close_overwrites + 1;
      end
    end
  end

endmodule
