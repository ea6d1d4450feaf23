// ============================================================================
// tb_fdb_xfm_ring_fv.sv : random frames, strips, poses and releases
// ============================================================================

module tb_fdb_xfm_ring_fv;
  import fdb_pkg::*;
  import fdb_xfm_pkg::*;

  localparam int CYCLES = 200_000;

  typedef logic [ROW_BITS-1:0] row_t;

  logic                     clk;
  logic                     rst_n;
  logic                     take;
  job_t                     take_job;
  logic                     form_start;
  logic                     form_done;
  logic                     wr_en;
  logic                     wr_ref;
  logic                     wr_eye;
  strip_field_e             wr_field;
  logic         [      3:0] wr_entry;
  logic                     pub_fwd;
  logic         [      3:0] pub_rev;
  logic                     pose_valid;
  logic                     pose_ref;
  logic                     pose_beat;
  logic                     pose_err;
  logic         [      3:0] pose_word;
  row_t         [      7:0] rows;

  fdb_xfm_ring_fv u_fv (
      .i_clk       (clk),
      .i_rst_n     (rst_n),
      .i_take      (take),
      .i_take_job  (take_job),
      .i_form_start(form_start),
      .i_form_done (form_done),
      .i_wr_en     (wr_en),
      .i_wr_ref    (wr_ref),
      .i_wr_eye    (wr_eye),
      .i_wr_field  (wr_field),
      .i_wr_entry  (wr_entry),
      .i_pub_fwd   (pub_fwd),
      .i_pub_rev   (pub_rev),
      .i_pose_valid(pose_valid),
      .i_pose_ref  (pose_ref),
      .i_pose_beat (pose_beat),
      .i_pose_err  (pose_err),
      .i_pose_word (pose_word),
      .i_fwd_rows  (rows[3:0]),
      .i_rev_need  (rows[7:4])
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  // ==========================================================================
  // Stimulus
  // ==========================================================================
  // Frames of 1 to 8 STRIP_MIN rows, a quarter of them without strips, and
  // NS = max(1, H >> log2) as the control unit forms it. Each release input
  // steps forward by up to four rows or jumps to the end of the frames
  // taken, and is pushed forward before it trails by ROW_SPAN.
  int resets;
  int frames;
  int strips;
  int releases;
  int full_starts;
  int long_lasts;
  int short_frames;
  int event_weight;
  int row_weight;

  task automatic draw_job();
    int log2;
    take_job          = '0;
    take_job.seq      = SEQ_BITS'($urandom);
    take_job.height   = DIM_BITS'($urandom_range(1, 8 * STRIP_MIN));
    take_job.strip_en = $urandom_range(0, 3) != 0;
    if (take_job.strip_en) begin
      log2                = STRIP_MIN_LOG2 + $urandom_range(0, 2);
      take_job.strip_log2 = STRIP_LOG2_BITS'(log2);
      take_job.strips     = STRIP_IDX_BITS'(int'(take_job.height) < (1 << log2) ? 1 : int'(take_job.height) >> log2);
    end else begin
      take_job.strip_log2 = STRIP_LOG2_BITS'(Y_BITS);
      take_job.strips     = STRIP_IDX_BITS'(1);
    end
  endtask

  initial begin
    resets       = 0;
    event_weight = 50;
    row_weight   = 30;
    rst_n        = 1'b0;
    take         = 1'b0;
    take_job     = '0;
    form_start   = 1'b0;
    form_done    = 1'b0;
    wr_en        = 1'b0;
    wr_ref       = 1'b0;
    wr_eye       = 1'b0;
    wr_field     = strip_field_e'(0);
    wr_entry     = '0;
    pub_fwd      = 1'b0;
    pub_rev      = '0;
    pose_valid   = 1'b0;
    pose_ref     = 1'b0;
    pose_beat    = 1'b0;
    pose_err     = 1'b0;
    pose_word    = '0;
    rows         = '0;

    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      @(negedge clk);
      take       = 1'b0;
      form_start = 1'b0;
      form_done  = 1'b0;
      wr_en      = 1'b0;
      pub_fwd    = 1'b0;
      pub_rev    = '0;
      pose_valid = 1'b0;
      if (cycle < 2 || $urandom_range(0, 19_999) == 0) begin
        rst_n        = 1'b0;
        resets       = resets + 1;
        event_weight = $urandom_range(10, 90);
        row_weight   = $urandom_range(5, 60);
        rows         = '0;
        continue;
      end
      rst_n = 1'b1;

      // Core
      if (u_fv.forming_r) begin
        if ($urandom_range(0, 99) < event_weight) begin
          wr_en    = 1'b1;
          wr_ref   = 1'($urandom);
          wr_eye   = 1'($urandom);
          wr_field = strip_field_e'($urandom_range(0, 5));
          case (wr_field)
            FIELD_FWD_H1: wr_entry = 4'(3 * $urandom_range(0, 2) + 2);
            FIELD_REV_H1: wr_entry = 4'($urandom_range(0, 5));
            default:      wr_entry = 4'($urandom_range(0, 8));
          endcase
        end
        pub_fwd = $urandom_range(0, 19) == 0;
        pub_rev = 4'($urandom) & {4{$urandom_range(0, 9) == 0}};
        form_done = $urandom_range(0, 99) < event_weight / 4;
      end else if (u_fv.next_valid) begin
        form_start = $urandom_range(0, 99) < event_weight;
        wr_en      = form_start && $urandom_range(0, 1) == 0;
        wr_field   = FIELD_FWD_H0;
      end else if (u_fv.frames_r != 2'd2 && $urandom_range(0, 99) < event_weight / 2) begin
        take = 1'b1;
        draw_job();
      end

      // Read engine
      if ($urandom_range(0, 99) < event_weight) begin
        pose_ref  = 1'($urandom);
        pose_beat = u_fv.half_r[pose_ref];
        if (pose_beat || int'(u_fv.begun_r[pose_ref]) < POSE_BUF_ENTRIES) begin
          pose_valid = 1'b1;
          pose_err   = $urandom_range(0, 49) == 0;
          pose_word  = 4'($urandom);
        end
      end

      // Warpers
      for (int k = 0; k < 8; k++) begin
        row_t behind;
        behind = u_fv.take_row_r - rows[k];
        if (int'(behind) > ROW_SPAN - 8) begin
          rows[k] = rows[k] + row_t'(8);
        end else if (behind != '0 && $urandom_range(0, 99) < row_weight) begin
          if ($urandom_range(0, 19) == 0) begin
            rows[k] = u_fv.take_row_r;
          end else begin
            rows[k] = rows[k] + row_t'($urandom_range(0, int'(behind) < 4 ? int'(behind) : 4));
          end
        end
      end
    end

    if (releases == 0 || full_starts == 0) begin
      $error("xring sim: no release, or no strip started into a full ring");
    end
    if (long_lasts == 0 || short_frames == 0) begin
      $error("xring sim: no long last strip, or no frame below STRIP_ROWS, formed");
    end
    $display("xring sim: %0d cycles, %0d resets, %0d frames, %0d strips, %0d releases, %0d starts into a full ring, %0d long last strips, %0d frames below STRIP_ROWS",
             CYCLES, resets, frames, strips, releases, full_starts, long_lasts, short_frames);
    $finish;
  end

  // ==========================================================================
  // Counts
  // ==========================================================================
  initial begin
    frames       = 0;
    strips       = 0;
    releases     = 0;
    full_starts  = 0;
    long_lasts   = 0;
    short_frames = 0;
  end

  always @(posedge clk) begin
    if (rst_n && take) begin
      frames <= frames + 1;
    end
    if (rst_n && form_done) begin
      strips <= strips + 1;
    end
    if (rst_n) begin
      releases <= releases + $countones(u_fv.rel_apply);
    end
    if (rst_n && form_start && (STRIP_RUN_BITS'(u_fv.run_r - u_fv.rel_r[0]) == STRIP_RUN_BITS'(STRIP_SLOTS - 1)
                                || STRIP_RUN_BITS'(u_fv.run_r - u_fv.rel_r[1]) == STRIP_RUN_BITS'(STRIP_SLOTS - 1))) begin
      full_starts <= full_starts + 1;
    end

    // Last strips of strip frames, by their length
    if (rst_n && form_done && u_fv.last && u_fv.head.strip_en) begin
      if (int'(u_fv.head.height) < (1 << u_fv.head.strip_log2)) begin
        short_frames <= short_frames + 1;
      end else if ((int'(u_fv.head.height) & ((1 << u_fv.head.strip_log2) - 1)) != 0) begin
        long_lasts <= long_lasts + 1;
      end
    end
  end

endmodule
