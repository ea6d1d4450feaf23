// ============================================================================
// tb_fdb_rev_rel_fv.sv : random frames, headers and row reads
// ============================================================================

module tb_fdb_rev_rel_fv;
  import fdb_pkg::*;

  localparam int CYCLES = 200_000;

  logic                clk;
  logic                rst_n;
  logic                start;
  logic [DIM_BITS-1:0] height;
  logic [DIM_BITS-1:0] out_height;
  logic                header;
  logic                lit;
  logic [  Y_BITS-1:0] lo;
  logic                ptr_end;
  logic                row_done;
  logic [DIM_BITS-1:0] row;

  fdb_rev_rel_fv u_fv (
      .i_clk       (clk),
      .i_rst_n     (rst_n),
      .i_start     (start),
      .i_height    (height),
      .i_out_height(out_height),
      .i_header    (header),
      .i_lit       (lit),
      .i_lo        (lo),
      .i_ptr_end   (ptr_end),
      .i_row_done  (row_done),
      .i_row       (row)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  // ==========================================================================
  // Stimulus
  // ==========================================================================
  // Frames of 2 to 24 rows with 1 to 16 output rows. Each lit header steps
  // lo_eff from rel_prev by up to four rows and now and then to the frame's
  // last row. Reads of a row finish after its header, the last one only
  // after the walk of the last row has started.
  int resets;
  int frames;
  int lit_rows;
  int watched;
  int watched_close;
  int event_weight;
  int lit_weight;

  initial begin
    resets        = 0;
    frames        = 0;
    lit_rows      = 0;
    watched       = 0;
    watched_close = 0;
    event_weight  = 50;
    lit_weight    = 80;
    rst_n         = 1'b0;
    start         = 1'b0;
    height        = '0;
    out_height    = '0;
    header        = 1'b0;
    lit           = 1'b0;
    lo            = '0;
    ptr_end       = 1'b0;
    row_done      = 1'b0;
    row           = '0;

    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      @(negedge clk);
      start    = 1'b0;
      header   = 1'b0;
      ptr_end  = 1'b0;
      row_done = 1'b0;
      if (cycle < 2 || $urandom_range(0, 19_999) == 0) begin
        rst_n        = 1'b0;
        resets       = resets + 1;
        event_weight = $urandom_range(10, 90);
        lit_weight   = $urandom_range(30, 100);
        row          = DIM_BITS'($urandom_range(0, 7));
        continue;
      end
      rst_n = 1'b1;

      if (!u_fv.running_r) begin
        if ($urandom_range(0, 99) < event_weight) begin
          start      = 1'b1;
          height     = DIM_BITS'(2 * $urandom_range(1, 12));
          out_height = DIM_BITS'($urandom_range(1, 16));
        end
        continue;
      end

      if (u_fv.headers_r < u_fv.out_height_r && $urandom_range(0, 99) < event_weight) begin
        lit = $urandom_range(0, 99) < lit_weight;
        if (!lit || u_fv.push_ready) begin
          header = 1'b1;
          if ($urandom_range(0, 9) == 0) begin
            lo = Y_BITS'(u_fv.height_r - 1'b1);
          end else begin
            lo = u_fv.rel_prev + Y_BITS'($urandom_range(0, 4));
            if (DIM_BITS'(lo) >= u_fv.height_r) begin
              lo = Y_BITS'(u_fv.height_r - 1'b1);
            end
          end
        end
      end else if (u_fv.headers_r == u_fv.out_height_r && !u_fv.ptr_ended_r && $urandom_range(
              0, 99
          ) < event_weight) begin
        ptr_end = 1'b1;
      end

      if (u_fv.done_r < u_fv.headers_r
          && (u_fv.ptr_ended_r || u_fv.done_r + 1'b1 < u_fv.out_height_r)
          && $urandom_range(
              0, 99
          ) < event_weight) begin
        row_done = 1'b1;
      end
    end

    if (watched == 0 || watched_close == 0) begin
      $error("release sim: watched row never read at its own release");
    end
    $display(
        "release sim: %0d cycles, %0d resets, %0d frames, %0d lit rows, %0d watched reads, %0d at the watched lo_eff",
        CYCLES, resets, frames, lit_rows, watched, watched_close);
    $finish;
  end

  always @(posedge clk) begin
    if (rst_n && u_fv.retired) begin
      frames <= frames + 1;
    end
    if (rst_n && u_fv.push) begin
      lit_rows <= lit_rows + 1;
    end
    if (rst_n && u_fv.reading) begin
      watched <= watched + 1;
      if (u_fv.release_row == u_fv.base_r + u_fv.tag_lo_r) begin
        watched_close <= watched_close + 1;
      end
    end
  end

endmodule
