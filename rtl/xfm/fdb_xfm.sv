// ============================================================================
// fdb_xfm.sv : transform generator
// ============================================================================

module fdb_xfm
  import fdb_pkg::*;
  import fdb_xfm_pkg::*;
  import fdb_xfm_rom_pkg::*;
(
    input  logic             i_clk,
    input  logic             i_rst_n,
    input  logic             i_job_valid,
    input  job_t             i_job,
    output logic             o_job_take,
    output bank_t [1:0]      o_bank,
    output logic  [1:0]      o_bank_loaded,
    output logic  [1:0]      o_bank_forward,
    output logic  [1:0][3:0] o_bank_reverse,
    output logic  [1:0][1:0] o_bank_blend,
    input  logic  [1:0]      i_bank_release,
    output logic             o_pose_event,
    output logic             o_pose_bank,
    output logic             o_busy,

    // Pose stream
    input  logic                     i_pose_valid,
    input  logic                     i_pose_ref,
    input  logic                     i_pose_beat,
    input  logic [AXI_DATA_BITS-1:0] i_pose_data,
    input  logic                     i_pose_err,
    output logic [              1:0] o_pose_free,

    // Strip ring
    output strip_t [1:0][STRIP_SLOTS-1:0] o_strip,
    input  logic   [3:0][   ROW_BITS-1:0] i_fwd_rows,
    input  logic   [3:0][   ROW_BITS-1:0] i_rev_need
);

  localparam int CTL_STAGES = EXEC_LAT + 2;
  localparam int WB         = CTL_STAGES - 1;

  localparam int ROM_INDEX = 7;
  localparam int ROM_BANKS = 1 << (PC_BITS - ROM_INDEX);

  localparam int QUEUE = 3;

  localparam logic [PC_BITS-1:0] PC_IDLE = PC_BITS'(1);
  localparam logic [PC_BITS-1:0] PC_FRAME = '0;
  localparam logic [PC_BITS-1:0] PC_STRIP = PC_BITS'(UCODE_STRIP_START);
  localparam logic [PC_BITS-1:0] PC_STRIP_NEXT = PC_STRIP + 1'b1;
  localparam logic [PC_BITS-1:0] PC_FIRST = PC_BITS'(UCODE_FIRST_START);
  localparam logic [PC_BITS-1:0] PC_FIRST_NEXT = PC_FIRST + 1'b1;
  localparam int STRIP_BANK = int'(PC_STRIP_NEXT[PC_BITS-1:ROM_INDEX]);
  localparam int FIRST_BANK = int'(PC_FIRST_NEXT[PC_BITS-1:ROM_INDEX]);

  // Two register sets, one per bank, because the frame part of the next job
  // can run between two strips of a job and must not overwrite the values
  // that the strip part reads from the frame part of its own job.
  localparam int SETS      = 2;
  localparam int SET_DEPTH = SETS * NUM_REGS;

  typedef enum logic [1:0] {
    ST_IDLE  = 2'd0,
    ST_RUN   = 2'd1,
    ST_DRAIN = 2'd2
  } state_e;

  typedef struct packed {
    logic    valid;
    uinstr_t word;
  } ctl_t;

  state_e                               state_r;
  logic                                 strip_item_r;
  logic                                 first_item_r;
  logic                                 bank_sel_r;
  logic    [          PC_BITS-1:0]      pc_r;
  logic    [        ROM_INDEX-1:0]      rom_index_r  [ ROM_BANKS];
  uinstr_t                              rom_r        [ ROM_BANKS];
  logic    [PC_BITS-ROM_INDEX-1:0]      rom_sel_r;
  uinstr_t                              word_r;
  uinstr_t                              queue_r      [   QUEUE-1];
  logic    [                  1:0]      count_r;
  logic                                 fetched_r;
  logic    [         NUM_REGS-1:0]      pending_r;
  ctl_t                                 ctl_r        [CTL_STAGES];
  bank_t   [                  1:0]      bank_r;
  logic    [                  1:0]      loaded_r;
  logic    [                  1:0]      forward_r;
  logic    [                  1:0][3:0] reverse_r;
  logic    [                  1:0][1:0] blend_r;
  logic                                 pose_event_r;
  logic                                 pose_bank_r;
  logic                                 busy_r;

  // ==========================================================================
  // Instruction classes
  // ==========================================================================
  function automatic logic reads_b(input xop_e op);
    return (op == XOP_FMUL) || (op == XOP_FADD) || (op == XOP_FSUB) || (op == XOP_FMAX)
        || (op == XOP_SEL);
  endfunction

  function automatic logic writes_reg(input xop_e op);
    return (op != XOP_END) && (op != XOP_STORE) && (op != XOP_PUBLISH);
  endfunction

  function automatic logic is_reg(input logic [SRC_BITS-1:0] src);
    return !src[SRC_BITS-1];
  endfunction

  function automatic logic is_pose(input logic [SRC_BITS-1:0] src);
    return src[SRC_BITS-1] && src[SRC_JOB_BIT] && (src[SRC_IDX_BITS-1:0] >= SRC_IDX_BITS'(JOB_POSE));
  endfunction

  // ==========================================================================
  // Strip ring
  // ==========================================================================
  logic                      take;
  logic [STRIP_RUN_BITS-1:0] take_base;
  logic                      next_valid;
  logic                      next_bank;
  logic                      next_first;
  logic                      next_last;
  pose_t [1:0]               next_pose;
  logic  [1:0]               next_use_job;
  logic                      form_start;
  logic                      form_done;
  logic                      wr_en;
  logic                      wr_ref;
  logic                      wr_eye;
  strip_field_e              wr_field;
  logic [3:0]                wr_entry;
  map_entry_t                wr_data;
  logic                      pub_fwd;
  logic [3:0]                pub_rev;
  logic                      ring_busy;
  logic                      started;
  logic [3:0][15:0]          bound;
  logic                      pose_flag;

  fdb_xfm_ring u_ring (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_take        (take),
      .i_take_job    (i_job),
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
      .i_pose_valid  (i_pose_valid),
      .i_pose_ref    (i_pose_ref),
      .i_pose_beat   (i_pose_beat),
      .i_pose_err    (i_pose_err),
      .i_pose_data   (i_pose_data),
      .o_pose_free   (o_pose_free),
      .o_strip       (o_strip),
      .i_fwd_rows    (i_fwd_rows),
      .i_rev_need    (i_rev_need),
      .o_busy        (ring_busy)
  );

  // ==========================================================================
  // Item start
  // ==========================================================================
  // A strip of a taken frame goes before the take of the next job. A job
  // taken while no frame has strips left to form runs the program of its
  // frame part and first strip, which starts the strip once the ring offers
  // it. Otherwise the job runs the frame part alone, because the strips of
  // the frame before must go first.
  bank_t fresh;
  logic  strip_start;
  logic  first_start;
  logic  use_first;

  assign strip_start = i_rst_n && (state_r == ST_IDLE) && next_valid;
  assign first_start = i_rst_n && (state_r != ST_IDLE) && first_item_r && !started && next_valid;
  assign form_start  = strip_start || first_start;
  assign take        = i_rst_n && (state_r == ST_IDLE) && !next_valid && i_job_valid
      && !bank_r[i_job.seq[0]].valid;
  assign o_job_take  = take;

  always_comb begin
    fresh            = bank_t'(0);
    fresh.job        = i_job;
    fresh.strip_base = take_base;
  end

  // ==========================================================================
  // Issue with scoreboard
  // ==========================================================================
  // One instruction per cycle, in order. An instruction waits while a source
  // or its destination register has a result in flight.
  logic hazard;
  logic issue;

  // In the program of a frame and its first strip, a read of a pose word
  // also waits until the strip has started.
  logic pose_wait;

  assign pose_wait = first_item_r && !started && (is_pose(word_r.src_a)
      || (reads_b(word_r.op) && is_pose(word_r.src_b)));
  assign hazard = (word_r.op != XOP_END) && ((is_reg(
      word_r.src_a
  ) && pending_r[word_r.src_a[REG_BITS-1:0]]) || (reads_b(
      word_r.op
  ) && is_reg(
      word_r.src_b
  ) && pending_r[word_r.src_b[REG_BITS-1:0]]) || (writes_reg(
      word_r.op
  ) && pending_r[word_r.dst[REG_BITS-1:0]]) || pose_wait);
  assign issue = (state_r == ST_RUN) && (count_r != '0) && !hazard;

  // ==========================================================================
  // Register file
  // ==========================================================================
  // Two copies give two read ports. Writes land one cycle before a waiting
  // reader can issue, so no bypass is needed.
  fp_t                 rdata_a;
  fp_t                 rdata_b;
  logic                wb_wen;

  // The register file reads its addresses from its own copy of the head
  // word's sources. At the layout build the macro address pins load these
  // bits enough that, shared with the hazard check, the issue misses the clock.
  (* keep *)logic [REG_BITS-1:0] raddr_a_r;
  (* keep *)logic [REG_BITS-1:0] raddr_b_r;
  logic [REG_BITS-1:0] wb_addr;
  fp_t                 wb_data;

  fdb_ram_1r1w #(
      .WIDTH(FP_BITS),
      .DEPTH(SET_DEPTH)
  ) u_regs_a (
      .i_clk  (i_clk),
      .i_wen  (wb_wen),
      .i_waddr({bank_sel_r, wb_addr}),
      .i_wdata(wb_data),
      .i_ren  (issue),
      .i_raddr({bank_sel_r, raddr_a_r}),
      .o_rdata(rdata_a)
  );

  fdb_ram_1r1w #(
      .WIDTH(FP_BITS),
      .DEPTH(SET_DEPTH)
  ) u_regs_b (
      .i_clk  (i_clk),
      .i_wen  (wb_wen),
      .i_waddr({bank_sel_r, wb_addr}),
      .i_wdata(wb_data),
      .i_ren  (issue),
      .i_raddr({bank_sel_r, raddr_b_r}),
      .o_rdata(rdata_b)
  );

  // ==========================================================================
  // Operand select
  // ==========================================================================
  // Job registers are read from the shadow copy in the bank of the item, and
  // the pose words of a strip from the ring or, where it says so, the job.
  logic [31:0] job_raw[1<<SRC_IDX_BITS];
  fp_t         op_a_r;
  fp_t         op_b_r;

  // The multiplier takes its own copy of the operands, which must not be
  // merged back into op_a_r and op_b_r. Shared, they load the Booth decode
  // with the adder and aux fan-out, and its first stage misses the clock.
  (* keep *)
  fp_t         mul_a_r;
  (* keep *)
  fp_t         mul_b_r;

  always_comb begin
    for (int i = 0; i < (1 << SRC_IDX_BITS); i++) begin
      job_raw[i] = '0;
    end
    for (int c = 0; c < 4; c++) begin
      job_raw[16*c+0] = bank_r[bank_sel_r].job.cam[c].fx;
      job_raw[16*c+1] = bank_r[bank_sel_r].job.cam[c].fy;
      job_raw[16*c+2] = bank_r[bank_sel_r].job.cam[c].cx;
      job_raw[16*c+3] = bank_r[bank_sel_r].job.cam[c].cy;
      for (int k = 0; k < 9; k++) begin
        job_raw[16*c+JOB_ROT+k] = bank_r[bank_sel_r].job.cam[c].rot[k];
      end
      for (int k = 0; k < 3; k++) begin
        job_raw[16*c+JOB_TRANS+k] = bank_r[bank_sel_r].job.cam[c].trans[k];
      end
    end
    for (int r = 0; r < 2; r++) begin
      for (int k = 0; k < 9; k++) begin
        job_raw[JOB_POSE+16*r+JOB_ROT+k] = next_use_job[r] ? bank_r[bank_sel_r].job.cam[r].rot[k]
            : next_pose[r].rot[k];
      end
      for (int k = 0; k < 3; k++) begin
        job_raw[JOB_POSE+16*r+JOB_TRANS+k] = next_use_job[r] ?
            bank_r[bank_sel_r].job.cam[r].trans[k] : next_pose[r].trans[k];
      end
    end
    job_raw[JOB_NEAR]   = bank_r[bank_sel_r].job.near_mm;
    job_raw[JOB_FAR]    = bank_r[bank_sel_r].job.far_mm;
    job_raw[JOB_WIDTH]  = 32'(bank_r[bank_sel_r].job.width);
    job_raw[JOB_HEIGHT] = 32'(bank_r[bank_sel_r].job.height);
  end

  function automatic fp_t operand(input logic [SRC_BITS-1:0] src, input fp_t rdata,
                                  input logic [31:0] raw);
    if (is_reg(src)) begin
      return rdata;
    end else if (src[SRC_JOB_BIT]) begin
      return job_value(raw, src[SRC_IDX_BITS-1:0]);
    end
    return const_value(src[SRC_IDX_BITS-1:0]);
  endfunction

  always_ff @(posedge i_clk) begin
    op_a_r <= operand(ctl_r[0].word.src_a, rdata_a, job_raw[ctl_r[0].word.src_a[SRC_IDX_BITS-1:0]]);
    op_b_r <= operand(ctl_r[0].word.src_b, rdata_b, job_raw[ctl_r[0].word.src_b[SRC_IDX_BITS-1:0]]);
  end

  always_ff @(posedge i_clk) begin
    mul_a_r <= operand(
        ctl_r[0].word.src_a, rdata_a, job_raw[ctl_r[0].word.src_a[SRC_IDX_BITS-1:0]]
    );
    mul_b_r <= operand(
        ctl_r[0].word.src_b, rdata_b, job_raw[ctl_r[0].word.src_b[SRC_IDX_BITS-1:0]]
    );
  end

  // ==========================================================================
  // Execution units
  // ==========================================================================
  fp_t                        mul_out;
  fp_t                        add_out;
  fp_t                        aux_out;
  logic signed [MAP_BITS-1:0] cvt_value;
  logic                       cvt_negative;

  fdb_xfm_fmul u_fmul (
      .i_clk(i_clk),
      .i_a  (mul_a_r),
      .i_b  (mul_b_r),
      .o_p  (mul_out)
  );

  fdb_xfm_fadd u_fadd (
      .i_clk(i_clk),
      .i_a  (op_a_r),
      .i_b  (op_b_r),
      .i_sub(ctl_r[1].word.op == XOP_FSUB),
      .o_s  (add_out)
  );

  fdb_xfm_aux u_aux (
      .i_clk  (i_clk),
      .i_op   (ctl_r[1].word.op),
      .i_cond (ctl_r[1].word.cond),
      .i_a    (op_a_r),
      .i_b    (op_b_r),
      .o_value(aux_out)
  );

  fdb_xfm_cvt u_cvt (
      .i_clk     (i_clk),
      .i_a       (op_a_r),
      .i_fmt     (ctl_r[1].word.fmt),
      .o_value   (cvt_value),
      .o_negative(cvt_negative)
  );

  // ==========================================================================
  // Write back
  // ==========================================================================
  ctl_t       wb;
  tgt_e       wb_class;
  logic [1:0] wb_index;
  logic [3:0] wb_entry;
  logic       wb_store;
  logic       wb_publish;
  logic       wb_end;

  assign wb         = ctl_r[WB];
  assign wb_wen     = wb.valid && writes_reg(wb.word.op);
  assign wb_addr    = wb.word.dst[REG_BITS-1:0];
  assign wb_store   = wb.valid && (wb.word.op == XOP_STORE);
  assign wb_publish = wb.valid && (wb.word.op == XOP_PUBLISH);
  assign wb_end     = wb.valid && (wb.word.op == XOP_END);
  assign wb_class   = tgt_e'(wb.word.dst[DST_BITS-1-:3]);
  assign wb_index   = wb.word.dst[TGT_ENTRY_BITS+:TGT_INDEX_BITS];
  assign wb_entry   = wb.word.dst[TGT_ENTRY_BITS-1:0];

  always_comb begin
    case (wb.word.op)
      XOP_FMUL:           wb_data = mul_out;
      XOP_FADD, XOP_FSUB: wb_data = add_out;
      default:            wb_data = aux_out;
    endcase
  end

  // ==========================================================================
  // Strip bounds and slot writes
  // ==========================================================================
  fdb_xfm_strip u_strip (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_take      (take),
      .i_form_start(form_start),
      .i_form_done (form_done),
      .i_next_last (next_last),
      .i_store     (wb_store),
      .i_class     (wb_class),
      .i_index     (wb_index),
      .i_entry     (wb_entry),
      .i_value     (cvt_value),
      .i_pub_fwd   (pub_fwd),
      .i_pub_rev   (pub_rev),
      .o_wr_en     (wr_en),
      .o_wr_ref    (wr_ref),
      .o_wr_eye    (wr_eye),
      .o_wr_field  (wr_field),
      .o_wr_entry  (wr_entry),
      .o_wr_data   (wr_data),
      .o_started   (started),
      .o_use_first (use_first),
      .o_bound     (bound),
      .o_pose_flag (pose_flag)
  );

  // ==========================================================================
  // Microcode fetch
  // ==========================================================================
  // The table is read in two cycles. Every bank of ROM_INDEX address bits is
  // looked up and registered, and the next cycle selects one into a queue of
  // QUEUE words whose head is word_r. The fetch runs ahead of the issue and is
  // held back only by a full queue, counted from registers, so that the issue
  // decision drives no enable of the banks. An item starts with its first
  // word taken from a constant. While idle, pc_r rests at PC_IDLE, and the
  // banks of both second words hold them for the start of either part.
  logic    [PC_BITS-1:0] pc_nxt;
  logic                  fetch;
  uinstr_t               arrival;
  uinstr_t               entry     [QUEUE];
  uinstr_t               entry_nxt [QUEUE];
  logic    [        1:0] kept;
  logic    [        1:0] count_nxt;

  logic rest;

  assign rest = ((state_r == ST_IDLE) && !strip_start && !take)
      || ((state_r == ST_DRAIN) && wb_end);

  always_comb begin
    fetch = 1'b0;
    if (state_r == ST_IDLE) begin
      fetch = take || strip_start;
    end else if (state_r == ST_RUN) begin
      fetch = ({1'b0, count_r} + fetched_r) < 3'(QUEUE);
    end
  end

  always_comb begin
    pc_nxt = pc_r;
    case (state_r)
      ST_IDLE: begin
        if (strip_start) begin
          pc_nxt = PC_STRIP_NEXT + 1'b1;
        end else if (take) begin
          pc_nxt = use_first ? PC_FIRST_NEXT + 1'b1 : PC_IDLE + 1'b1;
        end
      end
      ST_RUN: begin
        if (fetch) begin
          pc_nxt = pc_r + 1'b1;
        end
      end
      default: begin
        if (wb_end) begin
          pc_nxt = PC_IDLE;
        end
      end
    endcase
  end

  // Every bank reads its own copy of the low pc bits, which is loaded only
  // while pc_r points into that bank. A shared index would drive every bank
  // and miss the clock on its fan-out alone.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int b = 0; b < ROM_BANKS; b++) begin
        rom_index_r[b] <= '0;
      end
      rom_index_r[PC_IDLE[PC_BITS-1:ROM_INDEX]] <= PC_IDLE[ROM_INDEX-1:0];
      rom_index_r[STRIP_BANK] <= PC_STRIP_NEXT[ROM_INDEX-1:0];
      rom_index_r[FIRST_BANK] <= PC_FIRST_NEXT[ROM_INDEX-1:0];
    end else begin
      for (int b = 0; b < ROM_BANKS; b++) begin
        if (pc_nxt[PC_BITS-1:ROM_INDEX] == (PC_BITS - ROM_INDEX)'(b)) begin
          rom_index_r[b] <= pc_nxt[ROM_INDEX-1:0];
        end
      end
      if (rest) begin
        rom_index_r[STRIP_BANK] <= PC_STRIP_NEXT[ROM_INDEX-1:0];
        rom_index_r[FIRST_BANK] <= PC_FIRST_NEXT[ROM_INDEX-1:0];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int b = 0; b < ROM_BANKS; b++) begin
      rom_r[b] <= ucode_word({(PC_BITS - ROM_INDEX)'(b), rom_index_r[b]});
    end
    if (strip_start) begin
      rom_sel_r <= (PC_BITS - ROM_INDEX)'(STRIP_BANK);
    end else if (take && use_first) begin
      rom_sel_r <= (PC_BITS - ROM_INDEX)'(FIRST_BANK);
    end else begin
      rom_sel_r <= pc_r[PC_BITS-1:ROM_INDEX];
    end
  end

  // ==========================================================================
  // Instruction queue
  // ==========================================================================
  assign arrival = rom_r[rom_sel_r];

  always_comb begin
    entry[0] = word_r;
    for (int i = 1; i < QUEUE; i++) begin
      entry[i] = queue_r[i-1];
    end
    for (int i = 0; i < QUEUE; i++) begin
      entry_nxt[i] = (issue && (i < QUEUE - 1)) ? entry[(i+1)%QUEUE] : entry[i];
    end
    kept = count_r - 2'(issue);
    if (fetched_r) begin
      entry_nxt[kept] = arrival;
    end
    count_nxt = kept + 2'(fetched_r);
  end

  // The head word is formed for both outcomes of the issue, which then
  // selects one, so the late issue does not run through the queue select.
  (* keep *)uinstr_t word_hold;
  (* keep *)uinstr_t word_advance;

  assign word_hold    = (fetched_r && (count_r == 2'd0)) ? arrival : word_r;
  assign word_advance = (fetched_r && (count_r == 2'd1)) ? arrival : queue_r[0];

  // ==========================================================================
  // Sequencer
  // ==========================================================================
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r      <= ST_IDLE;
      strip_item_r <= 1'b0;
      first_item_r <= 1'b0;
      bank_sel_r   <= 1'b0;
      pc_r       <= PC_IDLE;
      fetched_r  <= 1'b0;
      count_r    <= '0;
      word_r     <= '0;
      raddr_a_r  <= '0;
      raddr_b_r  <= '0;
      busy_r     <= 1'b0;
    end else begin
      pc_r      <= pc_nxt;
      fetched_r <= fetch;
      case (state_r)
        ST_IDLE: begin
          if (strip_start || take) begin
            state_r      <= ST_RUN;
            busy_r       <= 1'b1;
            strip_item_r <= strip_start;
            first_item_r <= take && use_first;
            bank_sel_r   <= strip_start ? next_bank : i_job.seq[0];
            count_r      <= 2'd1;
            if (strip_start) begin
              word_r    <= ucode_word(PC_STRIP);
              raddr_a_r <= ucode_word(PC_STRIP).src_a[REG_BITS-1:0];
              raddr_b_r <= ucode_word(PC_STRIP).src_b[REG_BITS-1:0];
            end else if (use_first) begin
              word_r    <= ucode_word(PC_FIRST);
              raddr_a_r <= ucode_word(PC_FIRST).src_a[REG_BITS-1:0];
              raddr_b_r <= ucode_word(PC_FIRST).src_b[REG_BITS-1:0];
            end else begin
              word_r    <= ucode_word(PC_FRAME);
              raddr_a_r <= ucode_word(PC_FRAME).src_a[REG_BITS-1:0];
              raddr_b_r <= ucode_word(PC_FRAME).src_b[REG_BITS-1:0];
            end
          end
        end
        ST_RUN: begin
          count_r <= count_nxt;
          word_r    <= issue ? word_advance : word_hold;
          raddr_a_r <= issue ? word_advance.src_a[REG_BITS-1:0] : word_hold.src_a[REG_BITS-1:0];
          raddr_b_r <= issue ? word_advance.src_b[REG_BITS-1:0] : word_hold.src_b[REG_BITS-1:0];
          if (issue && (word_r.op == XOP_END)) begin
            state_r <= ST_DRAIN;
          end
        end
        default: begin
          if (wb_end) begin
            state_r <= ST_IDLE;
            busy_r  <= 1'b0;
            count_r <= '0;
          end
        end
      endcase
    end
  end

  always_ff @(posedge i_clk) begin
    for (int i = 1; i < QUEUE; i++) begin
      queue_r[i-1] <= entry_nxt[i];
    end
  end

  // ==========================================================================
  // Pipeline control and scoreboard
  // ==========================================================================
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int s = 0; s < CTL_STAGES; s++) begin
        ctl_r[s] <= '0;
      end
      pending_r <= '0;
    end else begin
      ctl_r[0] <= '{valid: issue, word: word_r};
      for (int s = 1; s < CTL_STAGES; s++) begin
        ctl_r[s] <= ctl_r[s-1];
      end
      if (wb_wen) begin
        pending_r[wb_addr] <= 1'b0;
      end
      if (issue && writes_reg(word_r.op)) begin
        pending_r[word_r.dst[REG_BITS-1:0]] <= 1'b1;
      end
    end
  end

  // ==========================================================================
  // Table banks
  // ==========================================================================
  // A bank is loaded from the take, shows the frame-level results for the
  // forward and reverse warpers and each eye's blend items from the PUBLISH
  // write back of the frame part that names them, and is valid from its END
  // write back. All its bits fall together at the release. Entry bit 0 of a
  // PUBLISH word names the maps of the strip being formed and marks its
  // slots, reverse map 2*eye+ref alone. The program of a frame and its first
  // strip also sets entry bit 1, which marks the bank in the same word, to
  // keep release 1.1's publish cycles.
  logic publish_forward;
  logic publish_reverse;
  logic publish_blend;
  logic publish_bank;

  assign publish_bank    = !wb_entry[0] || wb_entry[1];
  assign publish_forward = wb_publish && publish_bank && (wb_class == TGT_FWD_H0);
  assign publish_reverse = wb_publish && publish_bank && (wb_class == TGT_REV_H0);
  assign publish_blend   = wb_publish && (wb_class == TGT_WEIGHT);
  assign pub_fwd         = wb_publish && wb_entry[0] && (wb_class == TGT_FWD_H0);
  assign form_done       = wb_end && (strip_item_r || first_item_r);

  always_comb begin
    pub_rev           = '0;
    pub_rev[wb_index] = wb_publish && wb_entry[0] && (wb_class == TGT_REV_H0);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      loaded_r  <= '0;
      forward_r <= '0;
      reverse_r <= '0;
      blend_r   <= '0;
    end else begin
      for (int b = 0; b < 2; b++) begin
        if (i_bank_release[b]) begin
          loaded_r[b]  <= 1'b0;
          forward_r[b] <= 1'b0;
          reverse_r[b] <= '0;
          blend_r[b]   <= '0;
        end
      end
      if (take) begin
        loaded_r[i_job.seq[0]] <= 1'b1;
      end
      if (publish_forward) begin
        forward_r[bank_sel_r] <= 1'b1;
      end
      if (publish_reverse) begin
        reverse_r[bank_sel_r][wb_index] <= 1'b1;
      end
      if (publish_blend) begin
        blend_r[bank_sel_r][wb_index[0]] <= 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      bank_r[0].valid <= 1'b0;
      bank_r[1].valid <= 1'b0;
      pose_event_r    <= 1'b0;
      pose_bank_r     <= 1'b0;
    end else begin
      pose_event_r <= 1'b0;
      for (int b = 0; b < 2; b++) begin
        if (i_bank_release[b]) begin
          bank_r[b].valid <= 1'b0;
        end
      end
      if (take) begin
        bank_r[i_job.seq[0]] <= fresh;
      end
      if (wb_store) begin
        case (wb_class)
          TGT_G: bank_r[bank_sel_r].g <= G_BITS'(clamp(cvt_value, G_MAX));
          TGT_WEIGHT: begin
            bank_r[bank_sel_r].weight[wb_index[0]] <= WEIGHT_BITS'(clamp(cvt_value, WEIGHT_ONE));
          end
          TGT_MISC: begin
            if (int'(wb_entry) == MISC_DIR) begin
              bank_r[bank_sel_r].dir_left[wb_index] <= cvt_negative;
            end
          end
          default: ;
        endcase
      end
      if (wb_end && !strip_item_r) begin
        bank_r[bank_sel_r].valid <= 1'b1;
      end
      if (form_done) begin
        if (pose_flag) begin
          bank_r[bank_sel_r].pose_flag <= 1'b1;
        end
        pose_event_r <= pose_flag;
        pose_bank_r  <= bank_sel_r;
      end
    end
  end

  assign o_bank         = bank_r;
  assign o_bank_loaded  = loaded_r;
  assign o_bank_forward = forward_r;
  assign o_bank_reverse = reverse_r;
  assign o_bank_blend   = blend_r;
  assign o_busy         = busy_r || ring_busy;
  assign o_pose_event   = pose_event_r;
  assign o_pose_bank    = pose_bank_r;

  // ==========================================================================
  // Assertions
  // ==========================================================================
`ifndef SYNTHESIS
  initial begin
    assert (UCODE_ISSUE_LAT == ISSUE_LAT && ISSUE_LAT == CTL_STAGES + 1)
    else $error("microcode was scheduled for another pipeline depth");
    assert (UCODE_REGS <= NUM_REGS && UCODE_LEN + 2 <= (1 << PC_BITS))
    else $error("microcode does not fit the register file or the program counter");
    assert (STRIP_BANK != int'(PC_IDLE[PC_BITS-1:ROM_INDEX])
            && FIRST_BANK != int'(PC_IDLE[PC_BITS-1:ROM_INDEX]) && FIRST_BANK != STRIP_BANK)
    else $error("two programs start in one table bank");
  end

  a_take_needs_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_job_take |-> i_job_valid)
  else $error("job taken without a valid job");

  a_take_free_bank :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_job_take |-> !bank_r[i_job.seq[0]].valid)
  else $error("job taken into a valid bank");

  a_job_stable :
  assume property (@(posedge i_clk) disable iff (!i_rst_n)
    (i_job_valid && !o_job_take) |=> (i_job_valid && $stable(
      i_job
  )))
  else $error("job changed before it was taken");

  a_release_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_bank_release[0] |-> bank_r[0].valid)
  else $error("release of bank 0 while it is not valid");

  a_release_valid1 :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_bank_release[1] |-> bank_r[1].valid)
  else $error("release of bank 1 while it is not valid");

  a_fill_invalid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    ((state_r != ST_IDLE) && !strip_item_r) |-> !bank_r[bank_sel_r].valid)
  else $error("bank in use became valid before its tables were complete");

  a_strip_bank_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    ((state_r != ST_IDLE) && strip_item_r) |-> bank_r[bank_sel_r].valid)
  else $error("strip formed for a bank whose frame part is not final");

  a_wb_pending :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) wb_wen |-> pending_r[wb_addr])
  else $error("write back to a register with no result in flight");

  a_end_in_drain :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) wb_end |-> (state_r == ST_DRAIN))
  else $error("end of program outside the drain state");

  a_second_words :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (state_r == ST_IDLE) |-> ((rom_index_r[STRIP_BANK] == PC_STRIP_NEXT[ROM_INDEX-1:0])
                              && (rom_index_r[FIRST_BANK] == PC_FIRST_NEXT[ROM_INDEX-1:0])))
  else $error("second words of the programs not held while idle");

  a_issue_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) fetch |-> (int'(pc_r) <= UCODE_LEN + 2))
  else $error("program counter ran past the microcode");

  a_head_word :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (state_r == ST_RUN) |-> ((issue ? word_advance : word_hold) == entry_nxt[0]))
  else $error("generator head word differs from the queue");
  a_queue_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    ((state_r == ST_RUN) && fetched_r) |-> (kept < 2'(QUEUE)))
  else $error("instruction queue overflow");

  a_index_copy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    rom_index_r[pc_r[PC_BITS-1:ROM_INDEX]] == pc_r[ROM_INDEX-1:0])
  else $error("bank index copy differs from the program counter");

  a_store_entry :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) wb_store |-> (int'(wb_entry) < 9))
  else $error("store to a map entry out of range");

  a_misc_entry :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (wb_store && (wb_class == TGT_MISC)) |-> (int'(wb_entry) inside {MISC_DIR, MISC_BOUND}))
  else $error("store to an unknown direction or bound field");

  a_pose_event :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_pose_event |-> (bank_r[o_pose_bank].valid && bank_r[o_pose_bank].pose_flag))
  else $error("pose event without a valid flagged bank");

  a_take_unloaded :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_job_take |-> !loaded_r[i_job.seq[0]])
  else $error("job taken into a loaded bank");

  a_publish_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    publish_forward |-> (loaded_r[bank_sel_r] && !forward_r[bank_sel_r]
                         && !bank_r[bank_sel_r].valid))
  else $error("forward maps published twice or into a bank not being filled");

  a_publish_target :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    wb_publish |-> (publish_forward || publish_reverse || (publish_blend && (wb_index < 2))
                    || pub_fwd || (pub_rev != '0)))
  else $error("publish of an unknown table");

  a_reverse_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    publish_reverse |-> (loaded_r[bank_sel_r] && !reverse_r[bank_sel_r][wb_index]
                         && !bank_r[bank_sel_r].valid))
  else $error("reverse map published twice or into a bank not being filled");

  a_reverse_g :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (wb_store && (wb_class == TGT_G)) |-> (reverse_r[bank_sel_r] == '0))
  else $error("g stored after a reverse map was published");

  // Reverse maps and blend items are checked together, as one set per bank.
  // The set is written out in each property. Taken through a net assigned in
  // this loop, a_reverse_hold failed in Verilator 5.052 at a cycle where a
  // procedural check of the same net found no bit dropped.
  for (genvar b = 0; b < 2; b++) begin : g_reverse_check
    a_reverse_hold :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !i_bank_release[b] |=> (({blend_r[b], reverse_r[b]} & $past(
        {blend_r[b], reverse_r[b]}
    )) == $past(
        {blend_r[b], reverse_r[b]}
    )))
    else $error("reverse map or blend items withdrawn before their bank was released");

    a_valid_reverse :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (!bank_r[b].valid || ({blend_r[b], reverse_r[b]} == '1))
      && (({blend_r[b], reverse_r[b]} == '0) || loaded_r[b]))
    else $error("bank valid without its reverse maps and blend items, or either without a job");
  end

  // The blend items of eye e are its weight and the expansion directions of
  // maps 2e and 2e + 1.
  a_blend_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    publish_blend |-> (loaded_r[bank_sel_r] && !blend_r[bank_sel_r][wb_index[0]]
                       && !bank_r[bank_sel_r].valid))
  else $error("blend items published twice or into a bank not being filled");

  a_blend_final :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (wb_store && ((wb_class == TGT_WEIGHT)
                  || ((wb_class == TGT_MISC) && (int'(wb_entry) == MISC_DIR))))
      |-> !blend_r[bank_sel_r][(wb_class == TGT_WEIGHT) ? wb_index[0] : wb_index[1]])
  else $error("blend item stored after it was published");

  a_valid_forward0 :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (!bank_r[0].valid || forward_r[0]) && (!forward_r[0] || loaded_r[0]))
  else $error("bank 0 valid without forward maps, or forward maps without a job");

  a_valid_forward1 :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (!bank_r[1].valid || forward_r[1]) && (!forward_r[1] || loaded_r[1]))
  else $error("bank 1 valid without forward maps, or forward maps without a job");

  // ==========================================================================
  // Strips
  // ==========================================================================
  a_start_alone :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(form_start && take))
  else $error("strip started in the cycle of a take");

  a_start_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    form_start |-> (((state_r == ST_IDLE) || (first_item_r && !started)) && next_valid))
  else $error("strip started while busy or not offered");

  a_slot_store_strip :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    wr_en |-> ((state_r != ST_IDLE) && started && (strip_item_r || first_item_r)))
  else $error("slot written outside the strip being formed");

  a_bank_store_frame :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (wb_store && !strip_item_r && !first_item_r) |-> (wb_class inside {TGT_G, TGT_WEIGHT,
                                                                        TGT_MISC}))
  else $error("map stored by the frame part");

  a_first_offer :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    first_start |-> (next_first && (next_bank == bank_sel_r)))
  else $error("program of a frame and its first strip was offered another strip");

  a_pose_started :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (issue && (is_pose(word_r.src_a) || (reads_b(word_r.op) && is_pose(word_r.src_b))))
      |-> (started && (strip_item_r || first_item_r)))
  else $error("pose word read before its strip started");

  a_strip_store_class :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (wb_store && strip_item_r) |-> (wr_en || ((wb_class == TGT_MISC)
                                              && (int'(wb_entry) == MISC_BOUND))))
  else $error("strip part stored a frame-level result");

  a_pose_event_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_pose_event |-> ((int'(bound[0]) > BAND) || (int'(bound[1]) > BAND) || (int'(bound[2]) > BAND)
                      || (int'(bound[3]) > BAND)))
  else $error("pose event without a strip bound above BAND");

  a_pose_event_strip :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_pose_event |-> ($past(form_done) && (o_pose_bank == $past(bank_sel_r))))
  else $error("pose event outside the end of a strip");

  a_offer_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    ((state_r != ST_IDLE) && started) |-> (next_valid && (next_bank == bank_sel_r)))
  else $error("ring withdrew the strip being formed");

  // A frame's strips are formed in order, from its first to its last
  logic [1:0] frame_open_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      frame_open_r <= '0;
    end else if (form_start) begin
      frame_open_r[next_bank] <= !next_last;
    end
  end

  a_strip_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    form_start |-> (next_first == !frame_open_r[next_bank]))
  else $error("strip out of order within its frame");

  a_drain_progress :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (state_r == ST_RUN) && (word_r.op == XOP_END) |-> ##[1:CTL_STAGES+1] (state_r == ST_IDLE))
  else $error("drain did not finish");
  a_raddr_copy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (raddr_a_r == word_r.src_a[REG_BITS-1:0]) && (raddr_b_r == word_r.src_b[REG_BITS-1:0]))
  else $error("xfm: register file address copy differs from the head word");

`endif

endmodule
