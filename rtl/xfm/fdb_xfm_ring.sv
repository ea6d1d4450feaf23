// ============================================================================
// fdb_xfm_ring.sv : pose buffers, strip slots and slot releases
// ============================================================================

module fdb_xfm_ring
  import fdb_pkg::*;
  import fdb_xfm_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Frames, in take order
    input  logic                      i_take,
    /* verilator lint_off UNUSEDSIGNAL */
    input  job_t                      i_take_job,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic [STRIP_RUN_BITS-1:0] o_take_base,

    // Next strip, in running order
    output logic        o_next_valid,
    output logic        o_next_bank,
    output logic        o_next_first,
    output logic        o_next_last,
    output pose_t [1:0] o_next_pose,
    output logic  [1:0] o_next_use_job,
    input  logic        i_form_start,
    input  logic        i_form_done,

    // Slot writes of the strip being formed
    input logic               i_wr_en,
    input logic               i_wr_ref,
    input logic               i_wr_eye,
    input strip_field_e       i_wr_field,
    input logic         [3:0] i_wr_entry,
    input map_entry_t         i_wr_data,
    input logic               i_pub_fwd,
    input logic         [3:0] i_pub_rev,

    // Pose stream from the read engine
    input  logic                     i_pose_valid,
    input  logic                     i_pose_ref,
    input  logic                     i_pose_beat,
    input  logic                     i_pose_err,
    input  logic [AXI_DATA_BITS-1:0] i_pose_data,
    output logic [              1:0] o_pose_free,

    // Slots and their releases
    output strip_t [1:0][STRIP_SLOTS-1:0] o_strip,
    input  logic   [3:0][   ROW_BITS-1:0] i_fwd_rows,
    input  logic   [3:0][   ROW_BITS-1:0] i_rev_need,
    output logic                          o_busy
);

  localparam int MAP_WORDS = 9;

  // The program stores only the increment entries that can be nonzero, the
  // last column of a forward map and the first two rows of a reverse map.
  // The others read as zero and have no storage.
  localparam logic [MAP_WORDS-1:0] FWD_H1_KEPT = 9'b100_100_100;
  localparam logic [MAP_WORDS-1:0] REV_H1_KEPT = 9'b000_111_111;
  localparam int POSE_WORDS = 12;
  localparam int BEAT_WORDS = AXI_DATA_BITS / 32;
  localparam int PTR_BITS = $clog2(POSE_BUF_ENTRIES) + 1;

  typedef logic [STRIP_RUN_BITS-1:0] run_t;
  typedef logic [ROW_BITS-1:0] row_t;
  typedef logic [PTR_BITS-1:0] ptr_t;
  typedef logic [STRIP_SLOT_BITS-1:0] slot_t;
  typedef logic [STRIP_IDX_BITS-1:0] index_t;

  typedef struct packed {
    logic                        failed;
    logic [POSE_WORDS-1:0][31:0] word;
  } pose_entry_t;

  typedef struct packed {
    index_t                     strips;
    logic [STRIP_LOG2_BITS-1:0] strip_log2;
    logic [DIM_BITS-1:0]        height;
    logic                       strip_en;
    logic                       bank;
    row_t                       row_base;
    run_t                       strip_base;
  } frame_t;

  // Write targets of one eye, one-hot
  typedef struct packed {
    logic [MAP_WORDS-1:0] fwd_h0;
    logic [MAP_WORDS-1:0] fwd_h1;
    logic [MAP_WORDS-1:0] rev_h0;
    logic [MAP_WORDS-1:0] rev_h1;
    logic                 c0;
    logic                 c1;
  } target_t;

  function automatic pose_t pose_of(input logic [POSE_WORDS-1:0][31:0] word);
    pose_t pose;
    for (int w = 0; w < MAP_WORDS; w++) begin
      pose.rot[w] = word[w];
    end
    for (int w = 0; w < 3; w++) begin
      pose.trans[w] = word[MAP_WORDS+w];
    end
    return pose;
  endfunction

  function automatic target_t decode_target(input strip_field_e field, input logic [3:0] entry);
    target_t target;
    logic [MAP_WORDS-1:0] word;
    target = '0;
    word   = '0;
    if (int'(entry) < MAP_WORDS) begin
      word[entry] = 1'b1;
    end
    case (field)
      FIELD_FWD_H0: target.fwd_h0 = word;
      FIELD_FWD_H1: target.fwd_h1 = word;
      FIELD_REV_H0: target.rev_h0 = word;
      FIELD_REV_H1: target.rev_h1 = word;
      FIELD_QC0:    target.c0 = 1'b1;
      FIELD_QC1:    target.c1 = 1'b1;
      default:      target = '0;
    endcase
    return target;
  endfunction

  // ==========================================================================
  // Frame records
  // ==========================================================================
  // A record lives from the take until its last strip is formed.
  frame_t       frame_r    [2];
  logic         head_sel_r;
  logic   [1:0] frames_r;
  run_t         take_run_r;
  row_t         take_row_r;
  frame_t       head;
  logic         pop;
  logic         tail_sel;

  assign head     = frame_r[head_sel_r];
  assign tail_sel = head_sel_r ^ (frames_r == 2'd1);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      head_sel_r <= 1'b0;
      frames_r   <= '0;
      take_run_r <= '0;
      take_row_r <= '0;
    end else begin
      frames_r <= frames_r + 2'(i_take) - 2'(pop);
      if (pop) begin
        head_sel_r <= !head_sel_r;
      end
      if (i_take) begin
        take_run_r <= take_run_r + run_t'(i_take_job.strips);
        take_row_r <= take_row_r + row_t'(i_take_job.height);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      frame_r[0] <= '0;
      frame_r[1] <= '0;
    end else if (i_take) begin
      frame_r[tail_sel] <= '{
          strips: i_take_job.strips,
          strip_log2: i_take_job.strip_log2,
          height: i_take_job.height,
          strip_en: i_take_job.strip_en,
          bank: i_take_job.seq[0],
          row_base: take_row_r,
          strip_base: take_run_r
      };
    end
  end

  assign o_take_base = take_run_r;

  // ==========================================================================
  // Pose buffers
  // ==========================================================================
  // An entry counts only once its second beat is in, so the head entry never
  // changes while the core reads it.
  logic                                           pose_valid_a;
  logic                                           pose_ref_a;
  logic                                           pose_beat_a;
  logic                                           pose_err_a;
  logic [AXI_DATA_BITS-1:0]                       pose_data_a;
  logic [   POSE_WORDS-1:0][                31:0] pose_word_r     [2][POSE_BUF_ENTRIES];
  logic [              1:0][POSE_BUF_ENTRIES-1:0] pose_failed_r;
  ptr_t [              1:0]                       pose_wr_r;
  ptr_t [              1:0]                       pose_rd_r;
  logic [              1:0]                       pose_half_r;
  logic [              1:0]                       pose_half_err_r;
  logic [              1:0]                       pose_free_r;
  ptr_t [              1:0]                       pose_count;
  logic [              1:0]                       pose_pop;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pose_valid_a <= 1'b0;
    end else begin
      pose_valid_a <= i_pose_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    pose_ref_a  <= i_pose_ref;
    pose_beat_a <= i_pose_beat;
    pose_err_a  <= i_pose_err;
    pose_data_a <= i_pose_data;
  end

  for (genvar r = 0; r < 2; r++) begin : g_pose_count
    assign pose_count[r] = pose_wr_r[r] - pose_rd_r[r];
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pose_wr_r       <= '0;
      pose_rd_r       <= '0;
      pose_half_r     <= '0;
      pose_half_err_r <= '0;
    end else begin
      for (int r = 0; r < 2; r++) begin
        if (pose_valid_a && pose_ref_a == 1'(r)) begin
          pose_half_r[r] <= !pose_beat_a;
          if (!pose_beat_a) begin
            pose_half_err_r[r] <= pose_err_a;
          end else begin
            pose_wr_r[r] <= pose_wr_r[r] + 1'b1;
          end
        end
        if (pose_pop[r]) begin
          pose_rd_r[r] <= pose_rd_r[r] + 1'b1;
        end
      end
    end
  end

  logic [1:0][POSE_BUF_ENTRIES-1:0] pose_wen;

  always_comb begin
    for (int r = 0; r < 2; r++) begin
      for (int e = 0; e < POSE_BUF_ENTRIES; e++) begin
        pose_wen[r][e] = pose_valid_a && pose_ref_a == 1'(r)
                      && pose_wr_r[r][PTR_BITS-2:0] == (PTR_BITS - 1)'(e);
      end
    end
  end

  // The failed bits are reset so that the offer never carries an unknown
  always_ff @(posedge i_clk) begin
    for (int r = 0; r < 2; r++) begin
      for (int e = 0; e < POSE_BUF_ENTRIES; e++) begin
        if (!i_rst_n) begin
          pose_failed_r[r][e] <= 1'b0;
        end else if (pose_wen[r][e] && pose_beat_a) begin
          pose_failed_r[r][e] <= pose_half_err_r[r] || pose_err_a;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int r = 0; r < 2; r++) begin
      for (int e = 0; e < POSE_BUF_ENTRIES; e++) begin
        for (int w = 0; w < POSE_WORDS; w++) begin
          if (pose_wen[r][e] && pose_beat_a == 1'(w / BEAT_WORDS)) begin
            pose_word_r[r][e][w] <= pose_data_a[32*(w%BEAT_WORDS)+:32];
          end
        end
      end
    end
  end

  // ==========================================================================
  // Next strip offer
  // ==========================================================================
  // The offer is registered from state that only moves toward an offer
  // until a strip is done: records are only added, slots only freed and
  // entries only added. A registered offer therefore still holds a cycle
  // later. It is withdrawn for the cycle after a strip is done and held from
  // the start of a strip to its end.
  run_t              run_next_r;
  logic              forming_r;
  logic              offer_valid_r;
  logic              offer_bank_r;
  logic              offer_first_r;
  logic              offer_last_r;
  logic              offer_strip_en_r;
  row_t              offer_base_r;
  row_t              offer_length_r;
  pose_t       [1:0] offer_pose_r;
  logic        [1:0] offer_use_job_r;
  run_t        [1:0] rel_run_r;
  logic              hold;
  logic              ready;
  index_t            index;
  logic              first;
  logic              last;
  row_t              length;
  pose_entry_t [1:0] pose_head;
  logic        [1:0] slot_free;
  run_t        [1:0] held;

  assign hold  = i_form_start || forming_r;
  assign index = index_t'(run_next_r - head.strip_base);
  assign first = (index == '0);
  assign last  = (index == head.strips - 1'b1);

  always_comb begin
    if (last) begin
      length = row_t'(head.height);
    end else begin
      length = row_t'(row_t'(index) + 1'b1) << head.strip_log2;
    end
  end

  for (genvar r = 0; r < 2; r++) begin : g_offer_ref
    assign held[r] = run_next_r - rel_run_r[r];
    assign slot_free[r] = held[r] < run_t'(STRIP_SLOTS);
    assign pose_head[r] = '{
            failed: pose_failed_r[r][pose_rd_r[r][PTR_BITS-2:0]],
            word: pose_word_r[r][pose_rd_r[r][PTR_BITS-2:0]]
        };
  end

  assign ready = (frames_r != '0) && (&slot_free)
              && (!head.strip_en || (pose_count[0] != '0 && pose_count[1] != '0));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      forming_r        <= 1'b0;
      offer_valid_r    <= 1'b0;
      offer_bank_r     <= 1'b0;
      offer_first_r    <= 1'b0;
      offer_last_r     <= 1'b0;
      offer_strip_en_r <= 1'b0;
      offer_use_job_r  <= '0;
      offer_base_r     <= '0;
      offer_length_r   <= '0;
      run_next_r       <= '0;
    end else begin
      if (i_form_done) begin
        forming_r  <= 1'b0;
        run_next_r <= run_next_r + 1'b1;
      end else if (i_form_start) begin
        forming_r <= 1'b1;
      end
      if (i_form_done) begin
        offer_valid_r <= 1'b0;
      end else if (!hold) begin
        offer_valid_r    <= ready;
        offer_bank_r     <= head.bank;
        offer_first_r    <= first;
        offer_last_r     <= last;
        offer_strip_en_r <= head.strip_en;
        offer_use_job_r  <= {pose_head[1].failed, pose_head[0].failed} | {2{!head.strip_en}};
        offer_base_r     <= head.row_base;
        offer_length_r   <= length;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!hold) begin
      offer_pose_r[0] <= pose_of(pose_head[0].word);
      offer_pose_r[1] <= pose_of(pose_head[1].word);
    end
  end

  assign pop      = i_form_done && offer_last_r;
  assign pose_pop = {2{i_form_done && offer_strip_en_r}};

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pose_free_r <= '0;
    end else begin
      pose_free_r <= pose_pop;
    end
  end

  assign o_next_valid   = offer_valid_r;
  assign o_next_bank    = offer_bank_r;
  assign o_next_first   = offer_first_r;
  assign o_next_last    = offer_last_r;
  assign o_next_pose    = offer_pose_r;
  assign o_next_use_job = offer_use_job_r;
  assign o_pose_free    = pose_free_r;

  // ==========================================================================
  // Slot writes
  // ==========================================================================
  // Writes pass two registers, the second holding one-hot selects, so each
  // slot flop has the AND of two flops as its enable. A strip counts as
  // formed for its releases only once its last write has landed.
  slot_t                                           form_slot;
  slot_t                                           form_slot_r;
  row_t                                            end_row_r    [STRIP_SLOTS];
  logic                                            wr_en_a;
  logic                                            wr_ref_a;
  logic                                            wr_eye_a;
  strip_field_e                                    wr_field_a;
  logic         [            3:0]                  wr_entry_a;
  map_entry_t                                      wr_data_a;
  slot_t                                           wr_slot_a;
  logic                                            pub_fwd_a;
  logic         [            3:0]                  pub_rev_a;
  logic                                            done_a;
  target_t      [            1:0][            1:0] target_b;
  logic         [            1:0][STRIP_SLOTS-1:0] wr_slot_b;
  map_entry_t   [            1:0]                  wr_data_b;
  logic         [STRIP_SLOTS-1:0]                  pub_fwd_b;
  logic         [            3:0][STRIP_SLOTS-1:0] pub_rev_b;
  logic                                            done_b;
  run_t                                            formed_run_r;

  assign form_slot = i_form_start ? slot_t'(run_next_r) : form_slot_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      form_slot_r  <= '0;
      wr_en_a      <= 1'b0;
      pub_fwd_a    <= 1'b0;
      pub_rev_a    <= '0;
      done_a       <= 1'b0;
      target_b     <= '0;
      wr_slot_b    <= '0;
      pub_fwd_b    <= '0;
      pub_rev_b    <= '0;
      done_b       <= 1'b0;
      formed_run_r <= '0;
    end else begin
      form_slot_r <= form_slot;

      wr_en_a   <= i_wr_en;
      pub_fwd_a <= i_pub_fwd;
      pub_rev_a <= i_pub_rev;
      done_a    <= i_form_done;

      for (int r = 0; r < 2; r++) begin
        for (int e = 0; e < 2; e++) begin
          target_b[r][e] <= (wr_en_a && wr_ref_a == 1'(r) && wr_eye_a == 1'(e)) ?
              decode_target(wr_field_a, wr_entry_a) : '0;
        end
        for (int s = 0; s < STRIP_SLOTS; s++) begin
          wr_slot_b[r][s] <= wr_en_a && wr_ref_a == 1'(r) && wr_slot_a == slot_t'(s);
        end
      end
      for (int s = 0; s < STRIP_SLOTS; s++) begin
        pub_fwd_b[s] <= pub_fwd_a && wr_slot_a == slot_t'(s);
        for (int k = 0; k < 4; k++) begin
          pub_rev_b[k][s] <= pub_rev_a[k] && wr_slot_a == slot_t'(s);
        end
      end
      done_b <= done_a;
      if (done_b) begin
        formed_run_r <= formed_run_r + 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    wr_ref_a   <= i_wr_ref;
    wr_eye_a   <= i_wr_eye;
    wr_field_a <= i_wr_field;
    wr_entry_a <= i_wr_entry;
    wr_data_a  <= i_wr_data;
    wr_slot_a  <= form_slot;
    wr_data_b  <= {2{wr_data_a}};
  end

  // The end row of a strip is taken from the held offer at the start, so the
  // add stays off the offer path.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int s = 0; s < STRIP_SLOTS; s++) begin
        end_row_r[s] <= '0;
      end
    end else if (i_form_start) begin
      end_row_r[slot_t'(run_next_r)] <= offer_base_r + offer_length_r;
    end
  end

  // ==========================================================================
  // Slot storage
  // ==========================================================================
  logic    [1:0][STRIP_SLOTS-1:0]      fwd_valid_r;
  logic    [1:0][STRIP_SLOTS-1:0][1:0] rev_valid_r;
  run_t                                run_r       [STRIP_SLOTS];
  map_t    [1:0]                       fwd_map_r   [          2] [STRIP_SLOTS];
  map_t    [1:0]                       rev_map_r   [          2] [STRIP_SLOTS];
  qconst_t [1:0]                       qc_r        [          2] [STRIP_SLOTS];
  logic    [1:0]                       rel_apply_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fwd_valid_r <= '0;
      rev_valid_r <= '0;
      for (int s = 0; s < STRIP_SLOTS; s++) begin
        run_r[s] <= '0;
      end
    end else begin
      if (i_form_start) begin
        run_r[slot_t'(run_next_r)] <= run_next_r;
      end
      for (int r = 0; r < 2; r++) begin
        for (int s = 0; s < STRIP_SLOTS; s++) begin
          if (rel_apply_r[r] && slot_t'(rel_run_r[r]) == slot_t'(s)) begin
            fwd_valid_r[r][s] <= 1'b0;
            rev_valid_r[r][s] <= '0;
          end else begin
            fwd_valid_r[r][s] <= fwd_valid_r[r][s] || pub_fwd_b[s];
            for (int e = 0; e < 2; e++) begin
              rev_valid_r[r][s][e] <= rev_valid_r[r][s][e] || pub_rev_b[2*e+r][s];
            end
          end
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int r = 0; r < 2; r++) begin
      for (int s = 0; s < STRIP_SLOTS; s++) begin
        for (int e = 0; e < 2; e++) begin
          for (int w = 0; w < MAP_WORDS; w++) begin
            if (wr_slot_b[r][s] && target_b[r][e].fwd_h0[w]) begin
              fwd_map_r[r][s][e].h0[w] <= wr_data_b[r];
            end
            if (FWD_H1_KEPT[w] && wr_slot_b[r][s] && target_b[r][e].fwd_h1[w]) begin
              fwd_map_r[r][s][e].h1[w] <= wr_data_b[r];
            end
            if (wr_slot_b[r][s] && target_b[r][e].rev_h0[w]) begin
              rev_map_r[r][s][e].h0[w] <= wr_data_b[r];
            end
            if (REV_H1_KEPT[w] && wr_slot_b[r][s] && target_b[r][e].rev_h1[w]) begin
              rev_map_r[r][s][e].h1[w] <= wr_data_b[r];
            end
          end
          if (wr_slot_b[r][s] && target_b[r][e].c0) begin
            qc_r[r][s][e].c0 <= wr_data_b[r];
          end
          if (wr_slot_b[r][s] && target_b[r][e].c1) begin
            qc_r[r][s][e].c1 <= wr_data_b[r];
          end
        end
      end
    end
  end

  for (genvar r = 0; r < 2; r++) begin : g_out_ref
    for (genvar s = 0; s < STRIP_SLOTS; s++) begin : g_out_slot
      map_t [1:0] fwd_map;
      map_t [1:0] rev_map;

      always_comb begin
        fwd_map = fwd_map_r[r][s];
        rev_map = rev_map_r[r][s];
        for (int e = 0; e < 2; e++) begin
          for (int w = 0; w < MAP_WORDS; w++) begin
            if (!FWD_H1_KEPT[w]) begin
              fwd_map[e].h1[w] = '0;
            end
            if (!REV_H1_KEPT[w]) begin
              rev_map[e].h1[w] = '0;
            end
          end
        end
      end

      assign o_strip[r][s] = '{
              fwd_valid: fwd_valid_r[r][s],
              rev_valid: rev_valid_r[r][s],
              run: run_r[s],
              fwd: fwd_map,
              rev: rev_map,
              qc: qc_r[r][s]
          };
    end
  end

  // ==========================================================================
  // Releases
  // ==========================================================================
  // A release is decided in one cycle and applied in the next, and the next
  // decision waits for it, so a strip is never released twice.
  row_t [3:0] fwd_rows_r;
  row_t [3:0] rev_need_r;
  logic [1:0] rel_go;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fwd_rows_r  <= '0;
      rev_need_r  <= '0;
      rel_apply_r <= '0;
      rel_run_r   <= '0;
    end else begin
      fwd_rows_r  <= i_fwd_rows;
      rev_need_r  <= i_rev_need;
      rel_apply_r <= rel_go;
      for (int r = 0; r < 2; r++) begin
        if (rel_apply_r[r]) begin
          rel_run_r[r] <= rel_run_r[r] + 1'b1;
        end
      end
    end
  end

  for (genvar r = 0; r < 2; r++) begin : g_release
    row_t       end_row;
    row_t [1:0] fwd_ahead;
    row_t [1:0] rev_ahead;
    logic       passed;

    assign end_row = end_row_r[slot_t'(rel_run_r[r])];

    for (genvar e = 0; e < 2; e++) begin : g_eye
      assign fwd_ahead[e] = fwd_rows_r[2*r+e] - end_row;
      assign rev_ahead[e] = rev_need_r[2*e+r] - end_row;
    end

    assign passed = !fwd_ahead[0][ROW_BITS-1] && !fwd_ahead[1][ROW_BITS-1]
                 && !rev_ahead[0][ROW_BITS-1] && !rev_ahead[1][ROW_BITS-1];
    assign rel_go[r] = passed && (rel_run_r[r] != formed_run_r) && !rel_apply_r[r];
  end

  // ==========================================================================
  // Status
  // ==========================================================================
  logic busy_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      busy_r <= 1'b0;
    end else begin
      busy_r <= (frames_r != '0) || forming_r || pose_valid_a || (|pose_half_r)
             || pose_count[0] != '0 || pose_count[1] != '0;
    end
  end

  assign o_busy = busy_r;

  // ==========================================================================
  // Assertions
  // ==========================================================================
`ifndef SYNTHESIS
  typedef enum logic [1:0] {
    SLOT_FREE,
    SLOT_FORMING,
    SLOT_HELD
  } slot_state_e;

  slot_state_e       slot_state_r[2][STRIP_SLOTS];
  slot_t             form_slot_a;
  slot_t             form_slot_b;
  run_t        [1:0] rel_last_r;
  logic        [1:0] rel_any_r;

  initial begin
    assert (STRIP_IDX_BITS <= STRIP_RUN_BITS && STRIP_SLOTS == 4 && 2 * BEAT_WORDS >= POSE_WORDS)
    else $fatal(1, "xfm_ring: strip widths do not fit");
  end

  always_ff @(posedge i_clk) begin
    form_slot_a <= form_slot;
    form_slot_b <= form_slot_a;
    if (!i_rst_n) begin
      rel_any_r <= '0;
      for (int r = 0; r < 2; r++) begin
        for (int s = 0; s < STRIP_SLOTS; s++) begin
          slot_state_r[r][s] <= SLOT_FREE;
        end
      end
    end else begin
      for (int r = 0; r < 2; r++) begin
        if (i_form_start) begin
          slot_state_r[r][slot_t'(run_next_r)] <= SLOT_FORMING;
        end
        if (done_b) begin
          slot_state_r[r][form_slot_b] <= SLOT_HELD;
        end
        if (rel_apply_r[r]) begin
          slot_state_r[r][slot_t'(rel_run_r[r])] <= SLOT_FREE;
          rel_last_r[r] <= rel_run_r[r];
          rel_any_r[r] <= 1'b1;
        end
      end
    end
  end

  for (genvar r = 0; r < 2; r++) begin : g_assert_ref
    a_start_free :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_form_start |-> slot_state_r[r][slot_t'(run_next_r)] == SLOT_FREE)
    else $error("xfm_ring: strip %0d started on a held slot of reference %0d", run_next_r, r);

    a_write_forming :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      wr_slot_b[r] != '0 |-> slot_state_r[r][form_slot_b] == SLOT_FORMING
                            && wr_slot_b[r] == STRIP_SLOTS'(1) << form_slot_b)
    else $error("xfm_ring: slot write of reference %0d outside its strip", r);

    a_release_held :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      rel_apply_r[r] |-> slot_state_r[r][slot_t'(rel_run_r[r])] == SLOT_HELD
                         && run_r[slot_t'(rel_run_r[r])] == rel_run_r[r])
    else $error("xfm_ring: strip %0d of reference %0d released but not held", rel_run_r[r], r);

    a_release_order :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      rel_apply_r[r] |-> (rel_any_r[r] ? rel_run_r[r] == rel_last_r[r] + 1'b1 : rel_run_r[r] == '0))
    else $error("xfm_ring: strip %0d of reference %0d released out of order", rel_run_r[r], r);

    a_pose_entries :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      pose_count[r] <= ptr_t'(POSE_BUF_ENTRIES))
    else $error("xfm_ring: %0d pose entries held for reference %0d", pose_count[r], r);

    a_pose_room :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      pose_valid_a && pose_ref_a == 1'(r) |-> pose_count[r] < ptr_t'(POSE_BUF_ENTRIES))
    else $error("xfm_ring: pose beat for the full buffer of reference %0d", r);

    a_pose_beat_order :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      pose_valid_a && pose_ref_a == 1'(r) |-> pose_beat_a == pose_half_r[r])
    else $error("xfm_ring: pose beat %0d of reference %0d out of order", pose_beat_a, r);
  end

  a_offer_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) forming_r |-> o_next_valid && $stable(
      {o_next_bank, o_next_first, o_next_last, o_next_pose, o_next_use_job}
  ))
  else $error("xfm_ring: offer of strip %0d changed while it was formed", run_next_r);

  a_start_offered :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_form_start |-> o_next_valid && !forming_r)
  else $error("xfm_ring: strip started without an offer");

  a_done_forming :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_form_done |-> forming_r)
  else $error("xfm_ring: strip done without a start");

  a_write_while_forming :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_wr_en || i_pub_fwd || (i_pub_rev != '0) |-> forming_r || i_form_start)
  else $error("xfm_ring: slot write or publish outside a strip");

  a_increment_kept :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_wr_en && (int'(i_wr_entry) < MAP_WORDS) |->
      !((i_wr_field == FIELD_FWD_H1) && !FWD_H1_KEPT[i_wr_entry])
      && !((i_wr_field == FIELD_REV_H1) && !REV_H1_KEPT[i_wr_entry]))
  else $error("xfm_ring: store to an increment entry that reads as zero");

  a_take_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_take |-> frames_r != 2'd2)
  else $error("xfm_ring: third frame taken");

  a_take_strips :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_take |-> i_take_job.strips != '0)
  else $error("xfm_ring: frame of no strips taken");
`endif

endmodule
