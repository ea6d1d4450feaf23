// ============================================================================
// tb_xring.sv : strip ring and pose buffer unit testbench
// ============================================================================

module tb_xring;
  import fdb_pkg::*;
  import fdb_xfm_pkg::*;

  localparam int MAP_WORDS = 9;
  localparam int POSE_WORDS = 12;
  localparam int BURST_ENTRIES = 4;

  // Cycles from the event to the output that answers it
  localparam longint PUB_LAT = 3;
  localparam longint RELEASE_LAT = 4;
  localparam longint OFFER_LAT = 2;
  localparam longint FREE_LAT = 1;
  localparam longint BUSY_LAT = 4;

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

  task automatic fail(input string message);
    fails++;
    if (fails <= 20) begin
      $display("FAIL cycle %0d: %s", cycle, message);
    end
  endtask

  // The message is formatted only when the check fails
  `define CHECK(condition, message) \
  begin \
    checks++; \
    if (!(condition)) fail(message); \
  end

  function automatic int pick(int lo, int hi);
    return lo + int'($urandom % 32'(hi - lo + 1));
  endfunction

  function automatic bit chance(int percent);
    return int'($urandom % 100) < percent;
  endfunction

  function automatic longint min2(longint a, longint b);
    return (a < b) ? a : b;
  endfunction

  // ==========================================================================
  // Device under test
  // ==========================================================================
  logic                                               take;
  job_t                                               take_job;
  logic         [STRIP_RUN_BITS-1:0]                  take_base;
  logic                                               next_valid;
  logic                                               next_bank;
  logic                                               next_first;
  logic                                               next_last;
  pose_t        [               1:0]                  next_pose;
  logic         [               1:0]                  next_use_job;
  logic                                               form_start;
  logic                                               form_done;
  logic                                               wr_en;
  logic                                               wr_ref;
  logic                                               wr_eye;
  strip_field_e                                       wr_field;
  logic         [               3:0]                  wr_entry;
  map_entry_t                                         wr_data;
  logic                                               pub_fwd;
  logic         [               3:0]                  pub_rev;
  logic                                               pose_valid;
  logic                                               pose_ref;
  logic                                               pose_beat;
  logic                                               pose_err;
  logic         [ AXI_DATA_BITS-1:0]                  pose_data;
  logic         [               1:0]                  pose_free;
  strip_t       [               1:0][STRIP_SLOTS-1:0] strip;
  logic         [               3:0][   ROW_BITS-1:0] fwd_rows;
  logic         [               3:0][   ROW_BITS-1:0] rev_need;
  logic                                               busy;

  fdb_xfm_ring u_dut (
      .i_clk         (clk),
      .i_rst_n       (rst_n),
      .i_take        (take),
      .i_take_job    (take_job),
      .o_take_base   (take_base),
      .o_next_valid  (next_valid),
      .o_next_bank   (next_bank),
      .o_next_first  (next_first),
      .o_next_last   (next_last),
      .o_next_pose   (next_pose),
      .o_next_use_job(next_use_job),
      .i_form_start  (form_start),
      .i_form_done   (form_done),
      .i_wr_en       (wr_en),
      .i_wr_ref      (wr_ref),
      .i_wr_eye      (wr_eye),
      .i_wr_field    (wr_field),
      .i_wr_entry    (wr_entry),
      .i_wr_data     (wr_data),
      .i_pub_fwd     (pub_fwd),
      .i_pub_rev     (pub_rev),
      .i_pose_valid  (pose_valid),
      .i_pose_ref    (pose_ref),
      .i_pose_beat   (pose_beat),
      .i_pose_err    (pose_err),
      .i_pose_data   (pose_data),
      .o_pose_free   (pose_free),
      .o_strip       (strip),
      .i_fwd_rows    (fwd_rows),
      .i_rev_need    (rev_need),
      .o_busy        (busy)
  );

  // ==========================================================================
  // Session settings
  // ==========================================================================
  string name;
  int    frames_goal;
  int    strip_pct;
  int    min_pct;
  bit    short_frames;
  int    err_pct;
  int    core_pct;
  int    start_pct;
  int    take_pct;
  int    beat_pct;
  int    fwd_pct;
  int    fwd_step;
  int    need_pct;
  int    need_lag;
  int    finish_pct;
  int    crop_pct;

  // ==========================================================================
  // Reference state
  // ==========================================================================
  // Frames and strips since reset, indexed by take order and by running
  // strip number. Rows and strip numbers are kept unwrapped here.
  typedef struct {
    int     strips;
    int     strip_log2;
    int     height;
    bit     strip_en;
    longint row_base;
    longint run_base;
    longint crop_end;
  } frame_m;

  typedef struct {
    int     frame;
    int     index;
    longint first_row;
    longint end_row;
  } strip_m;

  typedef struct {
    logic [POSE_WORDS-1:0][31:0] word;
    bit                          failed;
  } entry_m;

  frame_m        frames          [          $];
  strip_m        strips          [          $];
  longint        total_rows;

  // Core and offers
  bit            forming;
  longint        form_run;
  longint        formed;
  longint        wait_offer;
  logic          held_bank;
  logic          held_first;
  logic          held_last;
  pose_t   [1:0] held_pose;
  logic    [1:0] held_use_job;

  // Slots, as the reference expects them
  longint        slot_strip      [STRIP_SLOTS];
  longint        pub_fwd_at      [STRIP_SLOTS];
  longint        pub_rev_at      [          4] [STRIP_SLOTS];
  map_t    [1:0] exp_fwd         [          2] [STRIP_SLOTS];
  map_t    [1:0] exp_rev         [          2] [STRIP_SLOTS];
  qconst_t [1:0] exp_qc          [          2] [STRIP_SLOTS];
  bit            was_fwd         [          2] [STRIP_SLOTS];
  bit      [1:0] was_rev         [          2] [STRIP_SLOTS];
  bit            gone            [          2] [STRIP_SLOTS];

  // Releases
  longint        rel_next        [          2];
  longint        allowed_at      [          2];
  longint        releases        [          2];

  // Pose entries delivered and not yet freed, and frees due
  entry_m        exp_pose        [          2] [          $];
  longint        free_due        [          2] [          $];
  int            credits         [          2];

  // Rows
  longint        fwd_row         [          4];
  longint        need_row        [          4];

  // Tallies
  longint        offers;
  longint        entries_sent;
  longint        failed_sent;
  longint        one_strip_short;
  longint        long_last;
  longint        release_wraps;
  longint        busy_since;
  longint        idle_since;
  int            held_max;
  int            entries_max;

  // ==========================================================================
  // Jobs
  // ==========================================================================
  // STRIP_ROWS runs from STRIP_MIN to MAX_HEIGHT. Heights mix multiples of
  // STRIP_ROWS, long last strips and frames shorter than one strip.
  function automatic frame_m draw_frame();
    frame_m f;
    int     rows;
    f.strip_en = chance(strip_pct);
    f.strip_log2 = chance(min_pct) ? STRIP_MIN_LOG2 : pick(STRIP_MIN_LOG2, Y_BITS);
    rows = 1 << f.strip_log2;
    if (short_frames) begin
      f.height = pick(STRIP_MIN / 2, 5 * STRIP_MIN);
    end else begin
      case (pick(
          0, 4
      ))
        0:       f.height = rows * pick(1, MAX_HEIGHT / rows);
        1:       f.height = pick(8, rows);
        2:       f.height = STRIP_MIN;
        default: f.height = pick(8, MAX_HEIGHT);
      endcase
    end
    if (f.strip_en) begin
      f.strips = (f.height >> f.strip_log2 > 0) ? f.height >> f.strip_log2 : 1;
    end else begin
      f.strip_log2 = Y_BITS;
      f.strips     = 1;
    end
    return f;
  endfunction

  function automatic bit frame_finished(int frame);
    longint last;
    last = frames[frame].run_base + longint'(frames[frame].strips) - 1;
    return rel_next[0] > last && rel_next[1] > last;
  endfunction

  // ==========================================================================
  // Core model
  // ==========================================================================
  // One cycle of the core: a slot write, publish steps and the end of the
  // strip, alone or together
  typedef struct {
    bit           write;
    bit           ref_index;
    bit           eye;
    strip_field_e field;
    int           entry;
    bit           pub_fwd;
    bit [3:0]     pub_rev;
    bit           done;
  } item_t;

  item_t items[$];

  // The program stores only the last column of a forward increment and the
  // first two rows of a reverse one. The other entries must read as zero.
  function automatic bit increment_kept(strip_field_e field, int entry);
    if (field == FIELD_FWD_H1) begin
      return entry % 3 == 2;
    end
    if (field == FIELD_REV_H1) begin
      return entry < 6;
    end
    return 1'b1;
  endfunction

  // Reverse writes cover map 2e + r alone, forward writes all four maps.
  function automatic void add_writes(bit reverse, int map);
    item_t list[$];
    item_t item;
    int    fields[$];
    if (reverse) begin
      fields = '{int'(FIELD_REV_H0), int'(FIELD_REV_H1), int'(FIELD_QC0), int'(FIELD_QC1)};
    end else begin
      fields = '{int'(FIELD_FWD_H0), int'(FIELD_FWD_H1)};
    end
    item = '{write: 1'b1, field: FIELD_FWD_H0, default: 0};
    for (int r = 0; r < 2; r++) begin
      for (int e = 0; e < 2; e++) begin
        if (reverse && map != 2 * e + r) begin
          continue;
        end
        foreach (fields[f]) begin
          item.ref_index = 1'(r);
          item.eye = 1'(e);
          item.field = strip_field_e'(fields[f]);
          if (item.field == FIELD_QC0 || item.field == FIELD_QC1) begin
            item.entry = 0;
            list.push_back(item);
          end else begin
            for (int w = 0; w < MAP_WORDS; w++) begin
              item.entry = w;
              if (increment_kept(item.field, w)) begin
                list.push_back(item);
              end
            end
          end
        end
      end
    end
    list.shuffle();
    // Some targets are written twice, and the later value stands.
    for (int i = 0; i < list.size(); i++) begin
      items.push_back(list[i]);
      if (chance(10)) begin
        items.push_back(list[pick(0, i)]);
      end
    end
  endfunction

  // A publish step comes with the last write of its maps or after it, and
  // the end of the strip with the last publish or after it.
  function automatic void plan_strip();
    item_t item;
    int    maps[$];
    items.delete();
    item = '{field: FIELD_FWD_H0, default: 0};
    add_writes(1'b0, 0);
    if (chance(30)) begin
      items[$].pub_fwd = 1'b1;
    end else begin
      item.pub_fwd = 1'b1;
      items.push_back(item);
    end
    item.pub_fwd = 1'b0;
    maps = '{0, 1, 2, 3};
    maps.shuffle();
    foreach (maps[k]) begin
      add_writes(1'b1, maps[k]);
      if (chance(30)) begin
        items[$].pub_rev[maps[k]] = 1'b1;
      end else begin
        item.pub_rev[maps[k]] = 1'b1;
        items.push_back(item);
      end
      item.pub_rev = '0;
    end
    if (chance(50)) begin
      items[$].done = 1'b1;
    end else begin
      item.done = 1'b1;
      items.push_back(item);
    end
  endfunction

  // Expected offer for the next strip, checked whenever one is shown
  task automatic check_offer();
    strip_m s;
    frame_m f;
    bit     ok;
    offers++;
    ok = form_run < longint'(strips.size());
    `CHECK(ok, $sformatf("%s: strip %0d offered before its frame was taken", name, form_run));
    if (!ok) begin
      return;
    end
    s = strips[form_run];
    f = frames[s.frame];
    for (int r = 0; r < 2; r++) begin
      `CHECK(form_run - longint'(STRIP_SLOTS) < rel_next[r], $sformatf(
             "%s: strip %0d offered while strip %0d of reference %0d is held",
             name,
             form_run,
             form_run - longint'(STRIP_SLOTS),
             r
             ));
    end
    `CHECK(next_bank == 1'(s.frame), $sformatf(
           "%s: strip %0d bank %0d", name, form_run, next_bank));
    `CHECK(next_first == (s.index == 0), $sformatf("%s: strip %0d first flag", name, form_run));
    `CHECK(next_last == (s.index == f.strips - 1), $sformatf(
           "%s: strip %0d last flag", name, form_run));
    for (int r = 0; r < 2; r++) begin
      if (!f.strip_en) begin
        `CHECK(next_use_job[r], $sformatf(
               "%s: strip %0d of a frame without strips not on the job pose", name, form_run));
      end else if (exp_pose[r].size() == 0) begin
        `CHECK(1'b0, $sformatf(
               "%s: strip %0d offered before its entry of reference %0d", name, form_run, r));
      end else begin
        `CHECK(next_use_job[r] == exp_pose[r][0].failed, $sformatf(
               "%s: strip %0d reference %0d use_job %0d, entry failed %0d",
               name,
               form_run,
               r,
               next_use_job[r],
               exp_pose[r][0].failed
               ));
        if (!exp_pose[r][0].failed) begin
          for (int w = 0; w < MAP_WORDS; w++) begin
            `CHECK(next_pose[r].rot[w] == exp_pose[r][0].word[w], $sformatf(
                   "%s: strip %0d reference %0d rotation word %0d", name, form_run, r, w));
          end
          for (int w = 0; w < 3; w++) begin
            `CHECK(next_pose[r].trans[w] == exp_pose[r][0].word[MAP_WORDS+w], $sformatf(
                   "%s: strip %0d reference %0d translation word %0d", name, form_run, r, w));
          end
        end
      end
    end
  endtask

  function automatic bit offer_due();
    if (forming || form_run >= longint'(strips.size())) begin
      return 1'b0;
    end
    for (int r = 0; r < 2; r++) begin
      if (form_run - longint'(STRIP_SLOTS) >= rel_next[r]) begin
        return 1'b0;
      end
      if (frames[strips[form_run].frame].strip_en && exp_pose[r].size() == 0) begin
        return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  task automatic core_step();
    item_t  item;
    int     slot;
    int     crop;
    frame_m f;
    slot = int'(form_run % longint'(STRIP_SLOTS));

    if (!forming) begin
      if (next_valid && chance(start_pct)) begin
        check_offer();
        form_start       = 1'b1;
        forming          = 1'b1;
        held_bank        = next_bank;
        held_first       = next_first;
        held_last        = next_last;
        held_pose        = next_pose;
        held_use_job     = next_use_job;
        slot_strip[slot] = form_run;
        pub_fwd_at[slot] = -1;
        for (int m = 0; m < 4; m++) begin
          pub_rev_at[m][slot] = -1;
        end
        for (int r = 0; r < 2; r++) begin
          gone[r][slot] = 1'b0;
        end
        plan_strip();
        if (!chance(30)) begin
          return;
        end
      end else begin
        if (frames.size() < frames_goal && chance(
                take_pct
            ) && (frames.size() < 2 || frame_finished(
                frames.size() - 2
            ))) begin
          f = draw_frame();
          f.row_base = total_rows;
          f.run_base = longint'(strips.size());
          crop = chance(crop_pct) ? pick(0, f.height) : f.height;
          f.crop_end = total_rows + longint'(crop);
          `CHECK(
              longint'(take_base) == f.run_base % (1 << STRIP_RUN_BITS), $sformatf(
              "%s: take base %0d, expected %0d", name, take_base, f.run_base % (1 << STRIP_RUN_BITS)
              ));
          take                = 1'b1;
          take_job            = '0;
          take_job.seq        = SEQ_BITS'(frames.size());
          take_job.height     = DIM_BITS'(f.height);
          take_job.strip_en   = f.strip_en;
          take_job.strip_log2 = STRIP_LOG2_BITS'(f.strip_log2);
          take_job.strips     = STRIP_IDX_BITS'(f.strips);
          take_job.pose_addr  = '0;
          for (int k = 0; k < f.strips; k++) begin
            strips.push_back('{frame: frames.size(), index: k,
                             first_row: total_rows + (longint'(k) << f.strip_log2),
                             end_row:
                             (
                             k == f.strips - 1
                             ) ?
                             total_rows + longint'(f.height)
                             :
                             total_rows
                             + (
                             longint'(k) + 1 << f.strip_log2
                             )
                             });
          end
          if (f.strip_en && f.height < (1 << f.strip_log2)) begin
            one_strip_short++;
          end
          if (f.strip_en && f.height % (1 << f.strip_log2) != 0 && f.strips > 1) begin
            long_last++;
          end
          total_rows += longint'(f.height);
          frames.push_back(f);
        end
        return;
      end
    end else if (!chance(core_pct)) begin
      return;
    end

    // One write or step of the strip being formed
    item = items.pop_front();
    if (item.write) begin
      wr_en    = 1'b1;
      wr_ref   = item.ref_index;
      wr_eye   = item.eye;
      wr_field = item.field;
      wr_entry = 4'(item.entry);
      wr_data  = map_entry_t'({$urandom, $urandom});
      case (item.field)
        FIELD_FWD_H0: exp_fwd[item.ref_index][slot][item.eye].h0[item.entry] = wr_data;
        FIELD_FWD_H1: exp_fwd[item.ref_index][slot][item.eye].h1[item.entry] = wr_data;
        FIELD_REV_H0: exp_rev[item.ref_index][slot][item.eye].h0[item.entry] = wr_data;
        FIELD_REV_H1: exp_rev[item.ref_index][slot][item.eye].h1[item.entry] = wr_data;
        FIELD_QC0:    exp_qc[item.ref_index][slot][item.eye].c0 = wr_data;
        default:      exp_qc[item.ref_index][slot][item.eye].c1 = wr_data;
      endcase
    end
    if (item.pub_fwd) begin
      pub_fwd = 1'b1;
      pub_fwd_at[slot] = cycle;
    end
    pub_rev = item.pub_rev;
    for (int m = 0; m < 4; m++) begin
      if (item.pub_rev[m]) begin
        pub_rev_at[m][slot] = cycle;
      end
    end
    if (item.done) begin
      form_done = 1'b1;
      forming   = 1'b0;
      if (frames[strips[form_run].frame].strip_en) begin
        for (int r = 0; r < 2; r++) begin
          void'(exp_pose[r].pop_front());
          free_due[r].push_back(cycle);
        end
      end
      form_run++;
    end
  endtask

  // ==========================================================================
  // Pose stream
  // ==========================================================================
  // Bursts of up to four entries alternate between the references within a
  // frame's tables, and each is granted only with room for all its entries.
  int                pose_frame;
  int                burst_index;
  bit                burst_ref;
  bit                in_burst;
  int                burst_first;
  int                burst_entries;
  int                beat_index;
  bit                burst_err;
  int                bad_beat;
  bit                entry_err;
  logic [15:0][31:0] entry_words   [BURST_ENTRIES];

  task automatic pose_step();
    frame_m f;
    int     entry;
    if (!in_burst) begin
      while (pose_frame < frames.size() && !frames[pose_frame].strip_en) begin
        pose_frame++;
      end
      if (pose_frame >= frames.size()) begin
        return;
      end
      f = frames[pose_frame];
      burst_first = burst_index * BURST_ENTRIES;
      burst_entries = (f.strips - burst_first < BURST_ENTRIES) ? f.strips - burst_first
                                                              : BURST_ENTRIES;
      if (credits[burst_ref] < burst_entries || !chance(beat_pct)) begin
        return;
      end
      credits[burst_ref] -= burst_entries;
      in_burst   = 1'b1;
      beat_index = 0;
      burst_err  = chance(err_pct);
      bad_beat   = chance(err_pct) ? pick(0, 2 * burst_entries - 1) : -1;
      for (int e = 0; e < burst_entries; e++) begin
        for (int w = 0; w < 16; w++) begin
          entry_words[e][w] = $urandom;
        end
      end
    end
    if (!chance(beat_pct)) begin
      return;
    end

    entry = beat_index / 2;
    pose_valid = 1'b1;
    pose_ref = burst_ref;
    pose_beat = 1'(beat_index % 2);
    pose_err = burst_err || beat_index == bad_beat;
    pose_data = entry_words[entry][8*(beat_index%2)+:8];
    if (beat_index % 2 == 0) begin
      entry_err = pose_err;
    end else begin
      exp_pose[burst_ref].push_back('{word: entry_words[entry][POSE_WORDS-1:0],
                                    failed: entry_err || pose_err});
      entries_sent++;
      if (entry_err || pose_err) begin
        failed_sent++;
      end
    end
    beat_index++;

    if (beat_index == 2 * burst_entries) begin
      in_burst = 1'b0;
      if (burst_ref) begin
        burst_index++;
        if (burst_index * BURST_ENTRIES >= frames[pose_frame].strips) begin
          burst_index = 0;
          pose_frame++;
        end
      end
      burst_ref = !burst_ref;
    end
  endtask

  // ==========================================================================
  // Forward rows and texture needs
  // ==========================================================================
  // A forward warper enters a strip only once its slot shows the strip's
  // forward maps, as the real one does. A texture need trails the forward
  // rows of its eye and jumps to the frame end once that eye has warped the
  // frame's rows up to its crop row. A cropped output frame ends before the
  // forward path has warped its last rows, so the need can pass them.
  function automatic int strip_of(longint row);
    int lo;
    int hi;
    int mid;
    lo = 0;
    hi = strips.size();
    while (lo < hi) begin
      mid = (lo + hi) / 2;
      if (strips[mid].end_row <= row) begin
        lo = mid + 1;
      end else begin
        hi = mid;
      end
    end
    return lo;
  endfunction

  task automatic rows_step();
    int     s;
    int     r;
    int     e;
    longint frame_end;
    longint limit;
    strip_t slot;
    for (int i = 0; i < 4; i++) begin
      r = i / 2;
      e = i % 2;
      if (chance(fwd_pct)) begin
        s = strip_of(fwd_row[i]);
        if (s < strips.size()) begin
          slot = strip[r][s%STRIP_SLOTS];
          if (slot.fwd_valid && slot.run == STRIP_RUN_BITS'(s)) begin
            fwd_row[i] = min2(fwd_row[i] + longint'(pick(1, fwd_step)), strips[s].end_row);
          end
        end
      end
    end
    for (int j = 0; j < 4; j++) begin
      e = j / 2;
      r = j % 2;
      s = strip_of(need_row[j]);
      if (s < strips.size()) begin
        frame_end = frames[strips[s].frame].row_base + longint'(frames[strips[s].frame].height);
        if (fwd_row[2*r+e] >= frames[strips[s].frame].crop_end && chance(finish_pct)) begin
          need_row[j] = frame_end;
        end else if (chance(need_pct)) begin
          limit = fwd_row[2*r+e] - longint'(need_lag);
          if (need_row[j] < limit) begin
            need_row[j] = min2(need_row[j] + longint'(pick(1, fwd_step)), limit);
          end
        end
      end
    end
    for (int i = 0; i < 4; i++) begin
      fwd_rows[i] = ROW_BITS'(fwd_row[i]);
      rev_need[i] = ROW_BITS'(need_row[i]);
    end
  endtask

  // ==========================================================================
  // Slot and release checks
  // ==========================================================================
  function automatic bit released_by_inputs(int r, longint run);
    longint end_row;
    end_row = strips[run].end_row;
    for (int e = 0; e < 2; e++) begin
      if (fwd_row[2*r+e] < end_row || need_row[2*e+r] < end_row) begin
        return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  // One half of a slot: its valid bit, run and maps against the reference
  task automatic check_half(input string half, input int r, input int s, input logic valid,
                            input logic [STRIP_RUN_BITS-1:0] run, input bit maps_equal,
                            input longint pub_at);
    longint expected;
    expected = slot_strip[s];
    if (valid) begin
      `CHECK(expected >= 0 && pub_at >= 0 && cycle - pub_at >= PUB_LAT, $sformatf(
             "%s: %s valid in slot %0d of reference %0d before its publish landed", name, half, s, r
             ));
      `CHECK(run == STRIP_RUN_BITS'(expected), $sformatf(
             "%s: slot %0d of reference %0d run %0d, expected %0d",
             name,
             s,
             r,
             run,
             STRIP_RUN_BITS'(expected)
             ));
      `CHECK(maps_equal, $sformatf(
             "%s: %s maps of strip %0d of reference %0d", name, half, expected, r));
    end else if (expected >= 0 && pub_at >= 0 && !gone[r][s]) begin
      `CHECK(cycle - pub_at <= PUB_LAT, $sformatf(
             "%s: %s maps of strip %0d of reference %0d not valid %0d cycles after publish",
             name,
             half,
             expected,
             r,
             cycle - pub_at
             ));
    end
  endtask

  task automatic check_slots();
    strip_t slot;
    longint run;
    for (int r = 0; r < 2; r++) begin
      // Releases the inputs now allow, for the oldest strip not released
      if (allowed_at[r] < 0 && rel_next[r] < form_run && released_by_inputs(r, rel_next[r])) begin
        allowed_at[r] = cycle;
      end
      if (allowed_at[r] >= 0) begin
        `CHECK(cycle - allowed_at[r] <= RELEASE_LAT, $sformatf(
               "%s: strip %0d of reference %0d not released %0d cycles after its rows passed",
               name,
               rel_next[r],
               r,
               cycle - allowed_at[r]
               ));
      end

      for (int s = 0; s < STRIP_SLOTS; s++) begin
        slot = strip[r][s];
        run  = slot_strip[s];
        if ((was_fwd[r][s] || was_rev[r][s] != '0) && !slot.fwd_valid && slot.rev_valid == '0) begin
          `CHECK(was_fwd[r][s] && was_rev[r][s] == '1, $sformatf(
                 "%s: strip %0d of reference %0d released before every valid bit", name, run, r));
          `CHECK(run == rel_next[r], $sformatf(
                 "%s: strip %0d of reference %0d released, expected strip %0d next",
                 name,
                 run,
                 r,
                 rel_next[r]
                 ));
          `CHECK(allowed_at[r] >= 0 && allowed_at[r] < cycle, $sformatf(
                 "%s: strip %0d of reference %0d released before its rows passed", name, run, r));
          if (run >= 256 && run < 256 + longint'(STRIP_SLOTS)) begin
            release_wraps++;
          end
          rel_next[r]++;
          releases[r]++;
          allowed_at[r] = -1;
          gone[r][s] = 1'b1;
        end else begin
          `CHECK(slot.fwd_valid == was_fwd[r][s] || !was_fwd[r][s], $sformatf(
                 "%s: forward valid of strip %0d of reference %0d fell alone", name, run, r));
          `CHECK((slot.rev_valid & was_rev[r][s]) == was_rev[r][s], $sformatf(
                 "%s: reverse valid of strip %0d of reference %0d fell alone", name, run, r));
        end
        check_half("forward", r, s, slot.fwd_valid, slot.run, slot.fwd == exp_fwd[r][s],
                   pub_fwd_at[s]);
        for (int e = 0; e < 2; e++) begin
          check_half($sformatf("reverse %0d", 2 * e + r), r, s, slot.rev_valid[e], slot.run,
                     slot.rev[e] == exp_rev[r][s][e] && slot.qc[e] == exp_qc[r][s][e],
                     pub_rev_at[2*e+r][s]);
        end
        was_fwd[r][s] = slot.fwd_valid;
        was_rev[r][s] = slot.rev_valid;
      end
    end

    // Fill of the ring and of the pose buffers
    for (int r = 0; r < 2; r++) begin
      if (form_run - rel_next[r] > longint'(held_max)) begin
        held_max = int'(form_run - rel_next[r]);
      end
      if (exp_pose[r].size() > entries_max) begin
        entries_max = exp_pose[r].size();
      end
    end
  endtask

  task automatic check_outputs();
    bit expect_busy;

    // Offers: a held offer stays put, and a due one shows in time
    if (forming) begin
      `CHECK(
          next_valid && next_bank == held_bank && next_first == held_first
            && next_last == held_last && next_pose === held_pose && next_use_job == held_use_job,
          $sformatf("%s: offer of strip %0d changed while it was formed", name, form_run));
    end
    if (offer_due() && !next_valid) begin
      wait_offer++;
      `CHECK(wait_offer <= OFFER_LAT, $sformatf(
             "%s: strip %0d not offered after %0d cycles", name, form_run, wait_offer));
    end else begin
      wait_offer = 0;
    end
    if (next_valid && !forming) begin
      `CHECK(offer_due(), $sformatf("%s: strip %0d offered early", name, form_run));
    end

    // Entry frees, one per reference and strip with strips enabled
    for (int r = 0; r < 2; r++) begin
      if (pose_free[r]) begin
        `CHECK(free_due[r].size() != 0, $sformatf("%s: entry of reference %0d freed twice", name, r
               ));
        if (free_due[r].size() != 0) begin
          void'(free_due[r].pop_front());
        end
        credits[r]++;
      end
      if (free_due[r].size() != 0) begin
        `CHECK(cycle - free_due[r][0] <= FREE_LAT, $sformatf(
               "%s: entry of reference %0d not freed %0d cycles after its strip",
               name,
               r,
               cycle - free_due[r][0]
               ));
      end
    end

    // Busy while frames have strips to form or entries are held
    expect_busy = forming || form_run < longint'(strips.size()) || exp_pose[0].size() != 0
               || exp_pose[1].size() != 0 || in_burst;
    if (expect_busy) begin
      idle_since = cycle;
      if (cycle - busy_since > BUSY_LAT) begin
        `CHECK(busy, $sformatf("%s: not busy with work held", name));
      end
    end else begin
      busy_since = cycle;
      if (cycle - idle_since > BUSY_LAT) begin
        `CHECK(!busy, $sformatf("%s: busy with nothing held", name));
      end
    end
  endtask

  // ==========================================================================
  // Cycle loop
  // ==========================================================================
  // Outputs are sampled and inputs driven on the falling edge. Pulses are
  // cleared in every cycle, also while a session is being switched, so that
  // none is held into a reset.
  bit running;

  always @(negedge clk) begin
    take       = 1'b0;
    form_start = 1'b0;
    form_done  = 1'b0;
    wr_en      = 1'b0;
    pub_fwd    = 1'b0;
    pub_rev    = '0;
    pose_valid = 1'b0;
    pose_err   = 1'b0;
    if (rst_n && running) begin
      cycle++;
      check_slots();
      check_outputs();
      core_step();
      pose_step();
      rows_step();
    end
  end

  // ==========================================================================
  // Sessions
  // ==========================================================================
  task automatic settings(input string session, input int frames_in, input int strip_in,
                          input int min_in, input bit short_in, input int err_in, input int core_in,
                          input int beat_in, input int fwd_in, input int step_in, input int need_in,
                          input int lag_in);
    name         = session;
    frames_goal  = frames_in;
    strip_pct    = strip_in;
    min_pct      = min_in;
    short_frames = short_in;
    err_pct      = err_in;
    core_pct     = core_in;
    start_pct    = 70;
    take_pct     = 30;
    beat_pct     = beat_in;
    fwd_pct      = fwd_in;
    fwd_step     = step_in;
    need_pct     = need_in;
    need_lag     = lag_in;
    finish_pct   = 20;
    crop_pct     = 30;
  endtask

  task automatic reset_model();
    frames.delete();
    strips.delete();
    total_rows = 0;
    forming = 1'b0;
    form_run = 0;
    wait_offer = 0;
    items.delete();
    for (int s = 0; s < STRIP_SLOTS; s++) begin
      slot_strip[s] = -1;
      pub_fwd_at[s] = -1;
      for (int m = 0; m < 4; m++) begin
        pub_rev_at[m][s] = -1;
      end
    end
    for (int r = 0; r < 2; r++) begin
      rel_next[r]   = 0;
      allowed_at[r] = -1;
      releases[r]   = 0;
      exp_pose[r].delete();
      free_due[r].delete();
      credits[r] = POSE_BUF_ENTRIES;
      for (int s = 0; s < STRIP_SLOTS; s++) begin
        was_fwd[r][s] = 1'b0;
        was_rev[r][s] = '0;
        gone[r][s] = 1'b0;
      end
    end
    for (int i = 0; i < 4; i++) begin
      fwd_row[i]  = 0;
      need_row[i] = 0;
      fwd_rows[i] = '0;
      rev_need[i] = '0;
    end
    pose_frame = 0;
    burst_index = 0;
    burst_ref = 1'b0;
    in_burst = 1'b0;
    offers = 0;
    entries_sent = 0;
    failed_sent = 0;
    one_strip_short = 0;
    long_last = 0;
    release_wraps = 0;
    busy_since = cycle;
    idle_since = cycle;
    held_max = 0;
    entries_max = 0;
    take = 1'b0;
    take_job = '0;
    form_start = 1'b0;
    form_done = 1'b0;
    wr_en = 1'b0;
    wr_ref = 1'b0;
    wr_eye = 1'b0;
    wr_field = FIELD_FWD_H0;
    wr_entry = '0;
    wr_data = '0;
    pub_fwd = 1'b0;
    pub_rev = '0;
    pose_valid = 1'b0;
    pose_ref = 1'b0;
    pose_beat = 1'b0;
    pose_err = 1'b0;
    pose_data = '0;
  endtask

  // A session starts with a reset, taken in whatever state the last one left
  task automatic start_session();
    running = 1'b0;
    @(negedge clk);
    rst_n = 1'b0;
    reset_model();
    repeat (3) @(negedge clk);
    rst_n   = 1'b1;
    running = 1'b1;
  endtask

  task automatic finish_session(input longint timeout);
    longint start;
    start = cycle;
    while (cycle - start <= timeout && !(frames.size() == frames_goal
           && rel_next[0] == longint'(strips.size()) && rel_next[1] == longint'(strips.size())
           && free_due[0].size() == 0 && free_due[1].size() == 0)) begin
      @(negedge clk);
    end
    repeat (int'(BUSY_LAT) + 2) @(negedge clk);
    `CHECK(rel_next[0] == longint'(strips.size()) && rel_next[1] == longint'(strips.size()),
           $sformatf(
           "%s: %0d and %0d of %0d strips released after %0d cycles",
           name,
           rel_next[0],
           rel_next[1],
           strips.size(),
           cycle - start));
    `CHECK(!busy, $sformatf("%s: busy at the end", name));
    for (int r = 0; r < 2; r++) begin
      for (int s = 0; s < STRIP_SLOTS; s++) begin
        `CHECK(!strip[r][s].fwd_valid && strip[r][s].rev_valid == '0, $sformatf(
               "%s: slot %0d of reference %0d valid at the end", name, s, r));
      end
    end
    $display(
        "xring: %s: %0d frames, %0d strips, %0d rows, %0d entries (%0d failed), %0d cycles, %0d strips and %0d entries held at most",
        name, frames.size(), strips.size(), total_rows, entries_sent, failed_sent, cycle - start,
        held_max, entries_max);
  endtask

  int seed;

  initial begin
    if (!$value$plusargs("seed=%d", seed)) begin
      seed = 1;
    end
    void'($urandom(seed));
    fails   = 0;
    checks  = 0;
    cycle   = 0;
    running = 1'b0;
    for (int r = 0; r < 2; r++) begin
      for (int q = 0; q < STRIP_SLOTS; q++) begin
        exp_fwd[r][q] = '0;
        exp_rev[r][q] = '0;
      end
    end

    // Jobs with and without strips, every STRIP_ROWS and height mix
    settings("mixed", 24, 70, 40, 1'b0, 10, 80, 70, 60, 8, 50, 8);
    start_session();
    finish_session(400000);
    `CHECK(
        one_strip_short > 0 && long_last > 0, $sformatf(
        "mixed: %0d frames shorter than a strip, %0d long last strips", one_strip_short, long_last
        ));
    `CHECK(failed_sent > 0, "mixed: no failed entry");

    // Short frames at STRIP_MIN, past the wrap of strip and row numbers. At
    // a STRIP_MIN of 32 the frames average about 90 rows, so more are taken.
    settings("wrap", (STRIP_MIN < 64) ? 250 : 150, 95, 100, 1'b1, 5, 100, 90, 80, 16, 70, 4);
    start_session();
    finish_session(800000);
    `CHECK(strips.size() > (1 << STRIP_RUN_BITS) + STRIP_SLOTS, $sformatf(
           "wrap: %0d strips", strips.size()));
    `CHECK(total_rows > (1 << ROW_BITS), $sformatf("wrap: %0d rows", total_rows));
    `CHECK(release_wraps == 2 * STRIP_SLOTS, $sformatf(
           "wrap: %0d releases past the wrap", release_wraps));

    // Slow rows, so that the ring and both pose buffers fill. The rows of a
    // strip must take longer than the core needs to form one, so they slow
    // down with STRIP_MIN.
    settings("slow rows", 12, 100, 100, 1'b0, 10, 100, 100, 20 * STRIP_MIN / 128, 2,
             20 * STRIP_MIN / 128, 16);
    start_session();
    finish_session(800000);
    `CHECK(held_max == STRIP_SLOTS, $sformatf("slow rows: %0d strips held at most", held_max));
    `CHECK(entries_max == POSE_BUF_ENTRIES, $sformatf(
           "slow rows: %0d entries held at most", entries_max));

    // Strips disabled
    settings("no strips", 16, 0, 0, 1'b0, 0, 80, 70, 60, 8, 50, 8);
    start_session();
    finish_session(400000);

    // Reset in mid-traffic, then a session from the first cycle after it
    settings("reset", 1000, 70, 50, 1'b0, 10, 80, 70, 60, 8, 50, 8);
    start_session();
    repeat (pick(3000, 9000)) @(negedge clk);
    `CHECK(offers > 0 && releases[0] > 0, "reset: no strip released before the reset");
    settings("after reset", 12, 70, 50, 1'b0, 10, 100, 70, 60, 8, 50, 8);
    take_pct = 100;
    start_session();
    finish_session(400000);

    $display("xring: %0d passed, %0d failed", checks - fails, fails);
    if (fails != 0) begin
      $fatal(1, "xring: test failed");
    end
    $finish;
  end

  `undef CHECK

endmodule
