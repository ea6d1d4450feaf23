// ============================================================================
// fdb_xfm_ring_fv.sv : strip slot ownership, releases and offers
// ============================================================================

module fdb_xfm_ring_fv
  import fdb_pkg::*;
  import fdb_xfm_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input logic i_take,
    input job_t i_take_job,

    input logic i_form_start,
    input logic i_form_done,

    input logic                     i_wr_en,
    input logic                     i_wr_ref,
    input logic                     i_wr_eye,
    input strip_field_e             i_wr_field,
    input logic [              3:0] i_wr_entry,
    input logic                     i_pub_fwd,
    input logic [              3:0] i_pub_rev,
    input logic                     i_pose_valid,
    input logic                     i_pose_ref,
    input logic                     i_pose_beat,
    input logic                     i_pose_err,
    input logic [              3:0] i_pose_word,

    input logic [3:0][ROW_BITS-1:0] i_fwd_rows,
    input logic [3:0][ROW_BITS-1:0] i_rev_need
);

  typedef logic [ROW_BITS-1:0] row_t;
  typedef logic [STRIP_RUN_BITS-1:0] run_t;
  typedef logic [STRIP_IDX_BITS-1:0] index_t;
  typedef logic [STRIP_SLOT_BITS-1:0] slot_t;
  typedef logic [$clog2(POSE_BUF_ENTRIES):0] count_t;

  typedef struct packed {
    index_t                     strips;
    logic [STRIP_LOG2_BITS-1:0] strip_log2;
    logic [DIM_BITS-1:0]        height;
    logic                       strip_en;
    logic                       bank;
    row_t                       row_base;
    run_t                       strip_base;
  } record_t;

  // ==========================================================================
  // Design under test
  // ==========================================================================
  logic [STRIP_RUN_BITS-1:0] take_base;
  logic                      next_valid;
  logic                      next_bank;
  logic                      next_first;
  logic                      next_last;
  logic [               1:0] next_use_job;
  logic [               1:0] pose_free;
  logic                      busy;

  // Only 4 bits of map and pose data are fed, because no property reads them
  fdb_xfm_ring u_dut (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_take        (i_take),
      .i_take_job    (i_take_job),
      .o_take_base   (take_base),
      .o_next_valid  (next_valid),
      .o_next_bank   (next_bank),
      .o_next_first  (next_first),
      .o_next_last   (next_last),
      .o_next_pose   (),
      .o_next_use_job(next_use_job),
      .i_form_start  (i_form_start),
      .i_form_done   (i_form_done),
      .i_wr_en       (i_wr_en),
      .i_wr_ref      (i_wr_ref),
      .i_wr_eye      (i_wr_eye),
      .i_wr_field    (i_wr_field),
      .i_wr_entry    (i_wr_entry),
      .i_wr_data     (map_entry_t'(i_wr_entry)),
      .i_pub_fwd     (i_pub_fwd),
      .i_pub_rev     (i_pub_rev),
      .i_pose_valid  (i_pose_valid),
      .i_pose_ref    (i_pose_ref),
      .i_pose_beat   (i_pose_beat),
      .i_pose_err    (i_pose_err),
      .i_pose_data   (AXI_DATA_BITS'(i_pose_word)),
      .o_pose_free   (pose_free),
      .o_strip       (),
      .i_fwd_rows    (i_fwd_rows),
      .i_rev_need    (i_rev_need),
      .o_busy        (busy)
  );

  // ==========================================================================
  // Frame and strip model
  // ==========================================================================
  // Frames in take order with their running row and strip bases, the index
  // of the next strip in the head frame, strips done and strips released.
  record_t    [1:0] record_r;
  logic             head_r;
  logic       [1:0] frames_r;
  row_t             take_row_r;
  run_t             take_run_r;
  index_t           index_r;
  run_t             run_r;
  logic             forming_r;
  run_t       [1:0] rel_r;
  row_t [STRIP_SLOTS-1:0] end_r;
  record_t          head;
  logic             tail;
  logic             last;
  row_t             end_row;
  logic       [1:0] rel_apply;

  assign head      = record_r[head_r];
  assign tail      = head_r ^ (frames_r == 2'd1);
  assign last      = index_r == head.strips - 1'b1;
  assign rel_apply = u_dut.rel_apply_r;

  always_comb begin
    if (last) begin
      end_row = head.row_base + row_t'(head.height);
    end else begin
      end_row = head.row_base + row_t'((int'(index_r) + 1) << head.strip_log2);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      head_r     <= 1'b0;
      frames_r   <= '0;
      take_row_r <= '0;
      take_run_r <= '0;
      index_r    <= '0;
      run_r      <= '0;
      forming_r  <= 1'b0;
      rel_r      <= '0;
      record_r   <= '0;
      end_r      <= '0;
    end else begin
      if (i_take) begin
        record_r[tail] <= '{
            strips: i_take_job.strips,
            strip_log2: i_take_job.strip_log2,
            height: i_take_job.height,
            strip_en: i_take_job.strip_en,
            bank: i_take_job.seq[0],
            row_base: take_row_r,
            strip_base: take_run_r
        };
        take_row_r <= take_row_r + row_t'(i_take_job.height);
        take_run_r <= take_run_r + run_t'(i_take_job.strips);
      end
      frames_r <= frames_r + 2'(i_take) - 2'(i_form_done && last);

      if (i_form_start) begin
        forming_r <= 1'b1;
        end_r[slot_t'(run_r)] <= end_row;
      end

      if (i_form_done) begin
        forming_r <= 1'b0;
        run_r     <= run_r + 1'b1;
        if (last) begin
          head_r  <= !head_r;
          index_r <= '0;
        end else begin
          index_r <= index_r + 1'b1;
        end
      end

      for (int r = 0; r < 2; r++) begin
        if (rel_apply[r]) begin
          rel_r[r] <= rel_r[r] + 1'b1;
        end
      end
    end
  end

  // ==========================================================================
  // Pose entry model
  // ==========================================================================
  // Entries complete and not yet popped, and entries begun and not yet
  // returned by o_pose_free, which is what the read engine holds credit for.
  count_t [1:0] entries_r;
  count_t [1:0] begun_r;
  logic   [1:0] half_r;
  logic         free_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      entries_r <= '0;
      begun_r   <= '0;
      half_r    <= '0;
      free_r    <= 1'b0;
    end else begin
      free_r <= i_form_done && head.strip_en;
      for (int r = 0; r < 2; r++) begin
        entries_r[r] <= entries_r[r] + count_t'(i_pose_valid && i_pose_ref == 1'(r) && i_pose_beat)
                      - count_t'(i_form_done && head.strip_en);
        begun_r[r] <= begun_r[r] + count_t'(i_pose_valid && i_pose_ref == 1'(r) && !i_pose_beat)
                    - count_t'(pose_free[r]);
        if (i_pose_valid && i_pose_ref == 1'(r)) begin
          half_r[r] <= !i_pose_beat;
        end
      end
    end
  end

  // ==========================================================================
  // Writes in flight and release inputs
  // ==========================================================================
  // Strip of each write stage, and the release inputs two cycles back, which
  // are the values a release decision in the cycle before was made from.
  run_t             run_a_r;
  run_t             run_b_r;
  row_t [7:0]       rows;
  row_t [7:0]       rows_a_r;
  row_t [7:0]       rows_b_r;
  logic [1:0][STRIP_SLOTS-1:0] written;

  assign rows = {i_rev_need, i_fwd_rows};

  always_ff @(posedge i_clk) begin
    run_a_r <= run_r;
    run_b_r <= run_a_r;
    if (!i_rst_n) begin
      rows_a_r <= '0;
      rows_b_r <= '0;
    end else begin
      rows_a_r <= rows;
      rows_b_r <= rows_a_r;
    end
  end

  for (genvar r = 0; r < 2; r++) begin : g_written
    assign written[r] = u_dut.wr_slot_b[r] | u_dut.pub_fwd_b | u_dut.pub_rev_b[r] | u_dut.pub_rev_b[2+r];
  end

  // ==========================================================================
  // Property terms
  // ==========================================================================
  logic [1:0] start_owned;
  logic [1:0] write_owned;
  logic [1:0] release_order;
  logic [1:0] release_rows;
  logic       offer_allowed;
  logic       offer_flags;
  logic       take_counted;
  logic       pose_returned;

  for (genvar r = 0; r < 2; r++) begin : g_terms
    row_t rel_end;
    logic [1:0] fwd_passed;
    logic [1:0] rev_passed;

    assign rel_end = end_r[slot_t'(rel_r[r])];

    for (genvar e = 0; e < 2; e++) begin : g_eye
      row_t fwd_ahead;
      row_t rev_ahead;

      assign fwd_ahead     = rows_b_r[2*r+e] - rel_end;
      assign rev_ahead     = rows_b_r[4+2*e+r] - rel_end;
      assign fwd_passed[e] = !fwd_ahead[ROW_BITS-1];
      assign rev_passed[e] = !rev_ahead[ROW_BITS-1];
    end

    assign start_owned[r]   = !i_form_start || run_t'(run_r - rel_r[r]) < run_t'(STRIP_SLOTS);
    assign write_owned[r]   = written[r] == '0
                           || (written[r] == STRIP_SLOTS'(1) << slot_t'(run_b_r)
                               && run_t'(run_b_r - rel_r[r]) < run_t'(STRIP_SLOTS)
                               && !(rel_apply[r] && rel_r[r] == run_b_r));
    assign release_order[r] = !rel_apply[r]
                           || (u_dut.rel_run_r[r] == rel_r[r]
                               && run_t'(run_r - rel_r[r] - 1'b1) < run_t'(STRIP_SLOTS));
    assign release_rows[r]  = !rel_apply[r] || (&fwd_passed && &rev_passed);
  end

  assign offer_allowed = !next_valid
                      || (frames_r != '0
                          && run_t'(run_r - rel_r[0]) < run_t'(STRIP_SLOTS)
                          && run_t'(run_r - rel_r[1]) < run_t'(STRIP_SLOTS)
                          && (!head.strip_en || (entries_r[0] != '0 && entries_r[1] != '0)));
  assign offer_flags   = !i_form_start
                      || (next_first == (index_r == '0) && next_last == last && next_bank == head.bank);
  assign take_counted  = take_base == take_run_r;
  assign pose_returned = pose_free == {2{free_r}};

  // ==========================================================================
  // Properties
  // ==========================================================================
`ifdef FORMAL
  fdb_fv_start u_start (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n)
  );

  localparam int FV_MAX_HEIGHT = 4 * STRIP_MIN;

  // Strip count of the control unit
  function automatic int strip_count(input int height, input int log2);
    return (height >> log2 == 0) ? 1 : height >> log2;
  endfunction

  // Jobs as the controller checks them, at most FV_MAX_HEIGHT rows, with
  // NS = max(1, H >> log2) or one strip of Y_BITS when strips are off
  always_comb begin
    if (i_rst_n && i_take) begin
      assume (frames_r != 2'd2 && !next_valid && !forming_r && !i_form_start);
      assume (i_take_job.height != '0 && int'(i_take_job.height) <= FV_MAX_HEIGHT);
      if (i_take_job.strip_en) begin
        assume (int'(i_take_job.strip_log2) >= STRIP_MIN_LOG2 && int'(i_take_job.strip_log2) <= Y_BITS);
        assume (int'(i_take_job.strips) == strip_count(int'(i_take_job.height), int'(i_take_job.strip_log2)));
      end else begin
        assume (int'(i_take_job.strip_log2) == Y_BITS && i_take_job.strips == index_t'(1));
      end
    end
  end

  // Core: a strip starts only when offered, is done after its start, and is
  // written and published between the two
  always_comb begin
    if (i_rst_n && i_form_start) begin
      assume (next_valid && !forming_r);
    end
    if (i_rst_n && i_form_done) begin
      assume (forming_r);
    end
    if (i_rst_n && (i_wr_en || i_pub_fwd || i_pub_rev != '0)) begin
      assume (forming_r || i_form_start);
    end
  end

  // Read engine: beats of an entry in order, beat 0 only with credit
  always_comb begin
    for (int r = 0; r < 2; r++) begin
      if (i_rst_n && i_pose_valid && i_pose_ref == 1'(r)) begin
        assume (i_pose_beat == half_r[r]);
        assume (i_pose_beat || int'(begun_r[r]) < POSE_BUF_ENTRIES);
      end
    end
  end

  // Warpers: each release input moves forward only, never past the end of
  // the frames taken, and trails it by at most ROW_SPAN rows
  always_comb begin
    for (int k = 0; k < 8; k++) begin
      if (i_rst_n) begin
        assume (row_t'(rows[k] - rows_a_r[k]) <= row_t'(take_row_r - rows_a_r[k]));
        assume (int'(row_t'(take_row_r - rows[k])) <= ROW_SPAN);
      end
    end
  end

  // Lemmas
  l_frames :
  assert property (@(posedge i_clk)
    !i_rst_n || (u_dut.frames_r == frames_r && u_dut.head_sel_r == head_r && frames_r != 2'd3
                 && u_dut.take_row_r == take_row_r && u_dut.take_run_r == take_run_r));
  l_strips :
  assert property (@(posedge i_clk)
    !i_rst_n || (u_dut.run_next_r == run_r && u_dut.forming_r == forming_r && (!forming_r || frames_r != '0)));
  l_index :
  assert property (@(posedge i_clk)
    !i_rst_n || (frames_r == '0 ? (index_r == '0 && take_run_r == run_r && !forming_r)
                                : (run_r == head.strip_base + run_t'(index_r) && index_r < head.strips)));
  l_bases :
  assert property (@(posedge i_clk)
    !i_rst_n || ((frames_r != 2'd2 || record_r[!head_r].strip_base == head.strip_base + run_t'(head.strips))
                 && (frames_r == '0 || take_run_r == record_r[!tail].strip_base + run_t'(record_r[!tail].strips))));
  for (genvar i = 0; i < 2; i++) begin : g_lemma_record
    record_t frame;

    assign frame = u_dut.frame_r[i];

    l_record :
    assert property (@(posedge i_clk)
      !i_rst_n || (frames_r == '0) || (frames_r == 2'd1 && 1'(i) != head_r)
      || (frame.strips == record_r[i].strips && frame.strip_log2 == record_r[i].strip_log2
          && frame.height == record_r[i].height && frame.strip_en == record_r[i].strip_en
          && frame.bank == record_r[i].bank && frame.row_base == record_r[i].row_base
          && frame.strip_base == record_r[i].strip_base && record_r[i].strips != '0
          && record_r[i].height != '0 && int'(record_r[i].height) <= FV_MAX_HEIGHT
          && (record_r[i].strip_en ? (int'(record_r[i].strip_log2) >= STRIP_MIN_LOG2
                                      && int'(record_r[i].strip_log2) <= Y_BITS
                                      && int'(record_r[i].strips)
                                         == strip_count(int'(record_r[i].height), int'(record_r[i].strip_log2)))
                                   : (int'(record_r[i].strip_log2) == Y_BITS && record_r[i].strips == index_t'(1)))));
  end
  for (genvar s = 0; s < STRIP_SLOTS; s++) begin : g_lemma_slot
    row_t slot_end;

    assign slot_end = u_dut.end_row_r[s];

    l_end :
    assert property (@(posedge i_clk) !i_rst_n || slot_end == end_r[s]);
  end
  l_offer :
  assert property (@(posedge i_clk)
    !i_rst_n || !u_dut.offer_valid_r
    || (frames_r != '0 && u_dut.offer_first_r == (index_r == '0) && u_dut.offer_last_r == last
        && u_dut.offer_bank_r == head.bank && u_dut.offer_strip_en_r == head.strip_en
        && u_dut.offer_base_r == head.row_base
        && u_dut.offer_base_r + u_dut.offer_length_r == end_row
        && run_t'(run_r - rel_r[0]) < run_t'(STRIP_SLOTS) && run_t'(run_r - rel_r[1]) < run_t'(STRIP_SLOTS)
        && (!head.strip_en || (u_dut.pose_count[0] != '0 && u_dut.pose_count[1] != '0))));
  l_offer_held :
  assert property (@(posedge i_clk) !i_rst_n || !forming_r || u_dut.offer_valid_r);
  l_pose :
  assert property (@(posedge i_clk)
    !i_rst_n || (int'(begun_r[0]) <= POSE_BUF_ENTRIES && int'(begun_r[1]) <= POSE_BUF_ENTRIES
                 && u_dut.pose_free_r == {2{free_r}}
                 && (!free_r || !u_dut.offer_valid_r)));
  for (genvar r = 0; r < 2; r++) begin : g_lemma_ref
    logic landing;

    assign landing = u_dut.pose_valid_a && u_dut.pose_ref_a == 1'(r);

    l_pose_ref :
    assert property (@(posedge i_clk)
      !i_rst_n || (entries_r[r] == u_dut.pose_count[r] + count_t'(landing && u_dut.pose_beat_a)
                   && half_r[r] == (landing ? !u_dut.pose_beat_a : u_dut.pose_half_r[r])
                   && begun_r[r] == entries_r[r] + count_t'(half_r[r]) + count_t'(free_r)
                   && int'(entries_r[r]) <= POSE_BUF_ENTRIES && int'(u_dut.pose_count[r]) <= POSE_BUF_ENTRIES));
    l_release :
    assert property (@(posedge i_clk)
      !i_rst_n || (u_dut.rel_run_r[r] == rel_r[r]
                   && u_dut.formed_run_r + run_t'(u_dut.done_a) + run_t'(u_dut.done_b) == run_r
                   && run_t'(u_dut.formed_run_r - rel_r[r]) <= run_t'(STRIP_SLOTS)
                   && run_t'(run_r + run_t'(forming_r) - rel_r[r]) <= run_t'(STRIP_SLOTS)
                   && (!rel_apply[r] || u_dut.formed_run_r != rel_r[r])
                   && (!u_dut.done_a || !forming_r) && !(u_dut.done_a && u_dut.done_b)));
    l_writes :
    assert property (@(posedge i_clk)
      !i_rst_n || ((!forming_r || u_dut.form_slot_r == slot_t'(run_r))
                   && (!(u_dut.wr_en_a || u_dut.pub_fwd_a || u_dut.pub_rev_a != '0)
                       || (u_dut.wr_slot_a == slot_t'(run_a_r) && run_t'(run_a_r - rel_r[r]) < run_t'(STRIP_SLOTS)
                           && run_t'(run_a_r - u_dut.formed_run_r - run_t'(u_dut.done_b)) < 2'd2))
                   && (written[r] == '0
                       || (run_t'(run_b_r - u_dut.formed_run_r) <= 1 && run_t'(run_b_r - rel_r[r]) < run_t'(STRIP_SLOTS)))
                   && (u_dut.wr_slot_b[r] == '0 || u_dut.wr_slot_b[r] == STRIP_SLOTS'(1) << slot_t'(run_b_r))
                   && (u_dut.pub_fwd_b == '0 || u_dut.pub_fwd_b == STRIP_SLOTS'(1) << slot_t'(run_b_r))));
  end
  for (genvar k = 0; k < 4; k++) begin : g_lemma_rows
    l_rows :
    assert property (@(posedge i_clk)
      !i_rst_n || (u_dut.fwd_rows_r[k] == rows_a_r[k] && u_dut.rev_need_r[k] == rows_a_r[4+k]));
    l_pub_rev :
    assert property (@(posedge i_clk)
      !i_rst_n || u_dut.pub_rev_b[k] == '0 || u_dut.pub_rev_b[k] == STRIP_SLOTS'(1) << slot_t'(run_b_r));
  end

  for (genvar r = 0; r < 2; r++) begin : g_prove_ref
    p_start_owned :
    assert property (@(posedge i_clk) !i_rst_n || start_owned[r]);
    p_write_owned :
    assert property (@(posedge i_clk) !i_rst_n || write_owned[r]);
    p_release_order :
    assert property (@(posedge i_clk) !i_rst_n || release_order[r]);
    p_release_rows :
    assert property (@(posedge i_clk) !i_rst_n || release_rows[r]);
  end
  p_offer_allowed :
  assert property (@(posedge i_clk) !i_rst_n || offer_allowed);
  p_offer_flags :
  assert property (@(posedge i_clk) !i_rst_n || offer_flags);
  p_take_counted :
  assert property (@(posedge i_clk) !i_rst_n || take_counted);
  p_pose_returned :
  assert property (@(posedge i_clk) !i_rst_n || pose_returned);
`else
  for (genvar r = 0; r < 2; r++) begin : g_check_ref
    p_start_owned :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) start_owned[r])
    else $error("xring: strip %0d started while strip %0d of reference %0d is held",
                $sampled(run_r), $sampled(rel_r[r]), r);
    p_write_owned :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) write_owned[r])
    else $error("xring: write of strip %0d to slots %b of reference %0d, oldest held %0d",
                $sampled(run_b_r), $sampled(written[r]), r, $sampled(rel_r[r]));
    p_release_order :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) release_order[r])
    else $error("xring: strip %0d of reference %0d released, expected %0d of %0d done",
                $sampled(u_dut.rel_run_r[r]), r, $sampled(rel_r[r]), $sampled(run_r));
    p_release_rows :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) release_rows[r])
    else $error("xring: strip %0d of reference %0d released before row %0d was passed",
                $sampled(rel_r[r]), r, $sampled(end_r[slot_t'(rel_r[r])]));
  end
  p_offer_allowed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) offer_allowed)
  else $error("xring: strip %0d offered without a frame, a free slot or pose entries", $sampled(run_r));
  p_offer_flags :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) offer_flags)
  else $error("xring: strip %0d started with first %0b last %0b bank %0b",
              $sampled(run_r), $sampled(next_first), $sampled(next_last), $sampled(next_bank));
  p_take_counted :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) take_counted)
  else $error("xring: take base %0d, expected %0d", $sampled(take_base), $sampled(take_run_r));
  p_pose_returned :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) pose_returned)
  else $error("xring: pose entries freed %b, expected %0b", $sampled(pose_free), $sampled(free_r));
`endif

endmodule
