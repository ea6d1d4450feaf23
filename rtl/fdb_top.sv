// ============================================================================
// fdb_top.sv : Farandole-DIBR view synthesis engine top level
// ============================================================================

module fdb_top
  import fdb_pkg::*;
(
    input  logic                                i_clk,
    input  logic                                i_rst_n,

    // Register slave
    input  logic                                i_csr_awvalid,
    output logic                                o_csr_awready,
    input  logic [CSR_ADDR_BITS-1:0]            i_csr_awaddr,
    input  logic [2:0]                          i_csr_awprot,
    input  logic                                i_csr_wvalid,
    output logic                                o_csr_wready,
    input  logic [CSR_DATA_BITS-1:0]            i_csr_wdata,
    input  logic [CSR_DATA_BITS/8-1:0]          i_csr_wstrb,
    output logic                                o_csr_bvalid,
    input  logic                                i_csr_bready,
    output logic [1:0]                          o_csr_bresp,
    input  logic                                i_csr_arvalid,
    output logic                                o_csr_arready,
    input  logic [CSR_ADDR_BITS-1:0]            i_csr_araddr,
    input  logic [2:0]                          i_csr_arprot,
    output logic                                o_csr_rvalid,
    input  logic                                i_csr_rready,
    output logic [CSR_DATA_BITS-1:0]            o_csr_rdata,
    output logic [1:0]                          o_csr_rresp,

    // Read master
    output logic                                o_rd_arvalid,
    input  logic                                i_rd_arready,
    output logic [RD_ID_BITS-1:0]               o_rd_arid,
    output logic [AXI_ADDR_BITS-1:0]            o_rd_araddr,
    output logic [AXI_LEN_BITS-1:0]             o_rd_arlen,
    output logic [2:0]                          o_rd_arsize,
    output logic [1:0]                          o_rd_arburst,
    input  logic                                i_rd_rvalid,
    output logic                                o_rd_rready,
    input  logic [RD_ID_BITS-1:0]               i_rd_rid,
    input  logic [AXI_DATA_BITS-1:0]            i_rd_rdata,
    input  logic [1:0]                          i_rd_rresp,
    input  logic                                i_rd_rlast,

    // Write master
    output logic                                o_wr_awvalid,
    input  logic                                i_wr_awready,
    output logic [WR_ID_BITS-1:0]               o_wr_awid,
    output logic [AXI_ADDR_BITS-1:0]            o_wr_awaddr,
    output logic [AXI_LEN_BITS-1:0]             o_wr_awlen,
    output logic [2:0]                          o_wr_awsize,
    output logic [1:0]                          o_wr_awburst,
    output logic                                o_wr_wvalid,
    input  logic                                i_wr_wready,
    output logic [AXI_DATA_BITS-1:0]            o_wr_wdata,
    output logic [AXI_STRB_BITS-1:0]            o_wr_wstrb,
    output logic                                o_wr_wlast,
    input  logic                                i_wr_bvalid,
    output logic                                o_wr_bready,
    input  logic [WR_ID_BITS-1:0]               i_wr_bid,
    input  logic [1:0]                          i_wr_bresp,

    // ISP pulses and compositor counters
    input  logic [1:0]                          i_isp_frame_start,
    input  logic [1:0]                          i_isp_row_done,
    output logic [1:0][15:0]                    o_eye_rows,
    output logic [1:0][SEQ_BITS-1:0]            o_eye_seq,
    output logic                                o_frame_done,
    output logic                                o_irq
);

  // ==========================================================================
  // Control and table banks
  // ==========================================================================
  logic                            job_valid;
  job_t                            job;
  logic                            job_take;
  bank_t [1:0]                     bank;
  logic  [1:0]                     bank_loaded;
  logic  [1:0]                     bank_forward;
  logic  [1:0][3:0]                bank_reverse;
  logic  [1:0][1:0]                bank_blend;
  logic  [1:0]                     bank_complete;
  bank_t [1:0]                     rd_bank;
  bank_t [1:0]                     fwd_bank;
  bank_t [3:0][1:0]                rev_bank;
  bank_t [1:0][1:0]                blend_bank;
  logic  [1:0]                     bank_release;
  logic                            pose_event;
  logic                            pose_bank;

  logic  [1:0]                     isp_started;
  logic  [1:0][SEQ_BITS-1:0]       isp_frame;
  logic  [1:0][15:0]               isp_rows;

  logic                            rd_err;
  logic                            rd_err_bank;
  logic                            wr_err;
  logic                            wr_err_bank;
  logic  [3:0]                     band_drop;
  logic  [3:0]                     band_drop_bank;
  logic  [3:0]                     win_drop;
  logic  [3:0]                     win_drop_bank;
  logic                            frame_done;
  logic  [SEQ_BITS-1:0]            frame_done_seq;
  logic                            frame_done_bank;
  logic  [SEQ_BITS-1:0]            next_done_seq;
  logic  [8:0][SEQ_BITS-1:0]       stream_frames;
  logic  [3:0][SEQ_BITS-1:0]       median_frames;
  logic  [12:0][SEQ_BITS-1:0]      forward_frames;
  logic                            forward_done_r;

  logic                            xfm_busy;
  logic                            rd_busy;
  logic  [3:0]                     fwd_busy;
  logic  [3:0]                     median_busy;
  logic  [3:0]                     band_ready;
  logic  [1:0]                     mesh_busy;
  logic  [3:0]                     zring_busy;
  logic                            busy;

  logic  [3:0]                     mesh_drop;
  logic  [3:0]                     mesh_drop_bank;
  logic  [1:0]                     mesh_flag;
  logic  [1:0]                     mesh_flag_bank;
  logic  [1:0]                     mesh_pace;
  logic  [1:0]                     mesh_pace_bank;

  // The band sweep after reset counts as busy so that idle means a frame can start
  assign busy = xfm_busy || rd_busy || (|fwd_busy) || (|median_busy) || !(&band_ready)
                || (|mesh_busy) || (|zring_busy);

  fdb_ctrl u_ctrl (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_csr_awvalid    (i_csr_awvalid),
      .o_csr_awready    (o_csr_awready),
      .i_csr_awaddr     (i_csr_awaddr),
      .i_csr_awprot     (i_csr_awprot),
      .i_csr_wvalid     (i_csr_wvalid),
      .o_csr_wready     (o_csr_wready),
      .i_csr_wdata      (i_csr_wdata),
      .i_csr_wstrb      (i_csr_wstrb),
      .o_csr_bvalid     (o_csr_bvalid),
      .i_csr_bready     (i_csr_bready),
      .o_csr_bresp      (o_csr_bresp),
      .i_csr_arvalid    (i_csr_arvalid),
      .o_csr_arready    (o_csr_arready),
      .i_csr_araddr     (i_csr_araddr),
      .i_csr_arprot     (i_csr_arprot),
      .o_csr_rvalid     (o_csr_rvalid),
      .i_csr_rready     (i_csr_rready),
      .o_csr_rdata      (o_csr_rdata),
      .o_csr_rresp      (o_csr_rresp),
      .i_isp_frame_start(i_isp_frame_start),
      .i_isp_row_done   (i_isp_row_done),
      .o_isp_started    (isp_started),
      .o_isp_frame      (isp_frame),
      .o_isp_rows       (isp_rows),
      .o_job_valid      (job_valid),
      .o_job            (job),
      .i_job_take       (job_take),
      .i_bank           (bank),
      .i_busy           (busy),
      .i_pose_event     (pose_event),
      .i_pose_bank      (pose_bank),
      .i_rd_err         (rd_err),
      .i_rd_err_bank    (rd_err_bank),
      .i_wr_err         (wr_err),
      .i_wr_err_bank    (wr_err_bank),
      .i_band_drop      (band_drop),
      .i_band_drop_bank (band_drop_bank),
      .i_win_drop       (win_drop),
      .i_win_drop_bank  (win_drop_bank),
      .i_mesh_drop      (mesh_drop),
      .i_mesh_drop_bank (mesh_drop_bank),
      .i_mesh_flag      (mesh_flag),
      .i_mesh_flag_bank (mesh_flag_bank),
      .i_mesh_pace      (mesh_pace),
      .i_mesh_pace_bank (mesh_pace_bank),
      .i_frame_done     (frame_done),
      .i_frame_done_seq (frame_done_seq),
      .i_frame_done_bank(frame_done_bank),
      .i_eye_rows       (o_eye_rows),
      .i_eye_seq        (o_eye_seq),
      .o_irq            (o_irq)
  );

  // ==========================================================================
  // Transform generator and strip ring
  // ==========================================================================
  logic                                 pose_valid;
  logic                                 pose_ref;
  logic                                 pose_beat;
  logic   [AXI_DATA_BITS-1:0]           pose_data;
  logic                                 pose_err;
  logic   [1:0]                         pose_free;
  strip_t [1:0][STRIP_SLOTS-1:0]        strip;
  logic   [3:0][ROW_BITS-1:0]           fwd_rows;
  logic   [3:0][ROW_BITS-1:0]           rev_need;

  fdb_xfm u_xfm (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_job_valid   (job_valid),
      .i_job         (job),
      .o_job_take    (job_take),
      .o_bank        (bank),
      .o_bank_loaded (bank_loaded),
      .o_bank_forward(bank_forward),
      .o_bank_reverse(bank_reverse),
      .o_bank_blend  (bank_blend),
      .i_bank_release(bank_release),
      .o_pose_event  (pose_event),
      .o_pose_bank   (pose_bank),
      .i_pose_valid  (pose_valid),
      .i_pose_ref    (pose_ref),
      .i_pose_beat   (pose_beat),
      .i_pose_data   (pose_data),
      .i_pose_err    (pose_err),
      .o_pose_free   (pose_free),
      .o_strip       (strip),
      .i_fwd_rows    (fwd_rows),
      .i_rev_need    (rev_need),
      .o_busy        (xfm_busy)
  );

  // ==========================================================================
  // Early bank views
  // ==========================================================================
  // The read engine and the write packers start a frame at the take, the
  // forward warpers and post-filters once the forward maps are final, each
  // reverse warper once its own map is final, and each eye's blender and hole
  // filler once that eye's blend items are final. Only the valid bit differs
  // from the full bank, which the control unit and the write engine's frame
  // done wait for.
  always_comb begin
    rd_bank  = bank;
    fwd_bank = bank;
    for (int b = 0; b < 2; b++) begin
      rd_bank[b].valid  = bank_loaded[b];
      fwd_bank[b].valid = bank_forward[b];
      bank_complete[b]  = bank[b].valid;
    end
    for (int k = 0; k < 4; k++) begin
      rev_bank[k] = bank;
      for (int b = 0; b < 2; b++) begin
        rev_bank[k][b].valid = bank_reverse[b][k];
      end
    end
    for (int e = 0; e < 2; e++) begin
      blend_bank[e] = bank;
      for (int b = 0; b < 2; b++) begin
        blend_bank[e][b].valid = bank_blend[b][e];
      end
    end
  end

  // ==========================================================================
  // Read engine
  // ==========================================================================
  logic    [3:0]                 dep_valid;
  logic    [3:0]                 dep_ready;
  logic    [3:0][DWORD_BITS-1:0] dep_data;
  logic    [1:0]                 tex_wvalid;
  tex_wr_t [1:0]                 tex_wr;
  logic    [1:0][ROW_BITS-1:0]   tex_rows;
  logic    [1:0][CROW_BITS-1:0]  tex_crows;
  logic    [1:0][ROW_BITS-1:0]   tex_lfree;
  logic    [1:0][CROW_BITS-1:0]  tex_cfree;
  logic    [1:0]                      knot_valid;
  logic    [1:0][AXI_DATA_BITS-1:0]   knot_data;
  logic    [1:0][KNOT_ROW_BITS-1:0]   knot_free;

  fdb_rd u_rd (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_bank         (rd_bank),
      .i_isp_started  (isp_started),
      .i_isp_frame    (isp_frame),
      .i_isp_rows     (isp_rows),
      .o_rd_arvalid   (o_rd_arvalid),
      .i_rd_arready   (i_rd_arready),
      .o_rd_arid      (o_rd_arid),
      .o_rd_araddr    (o_rd_araddr),
      .o_rd_arlen     (o_rd_arlen),
      .o_rd_arsize    (o_rd_arsize),
      .o_rd_arburst   (o_rd_arburst),
      .i_rd_rvalid    (i_rd_rvalid),
      .o_rd_rready    (o_rd_rready),
      .i_rd_rid       (i_rd_rid),
      .i_rd_rdata     (i_rd_rdata),
      .i_rd_rresp     (i_rd_rresp),
      .i_rd_rlast     (i_rd_rlast),
      .o_dep_valid    (dep_valid),
      .i_dep_ready    (dep_ready),
      .o_dep_data     (dep_data),
      .o_tex_wvalid   (tex_wvalid),
      .o_tex_wr       (tex_wr),
      .o_tex_rows     (tex_rows),
      .o_tex_crows    (tex_crows),
      .i_tex_lfree    (tex_lfree),
      .i_tex_cfree    (tex_cfree),
      .o_mesh_valid   (knot_valid),
      .o_mesh_data    (knot_data),
      .i_mesh_free    (knot_free),
      .o_pose_valid   (pose_valid),
      .o_pose_ref     (pose_ref),
      .o_pose_beat    (pose_beat),
      .o_pose_data    (pose_data),
      .o_pose_err     (pose_err),
      .i_pose_free    (pose_free),
      .o_rd_err       (rd_err),
      .o_rd_err_bank  (rd_err_bank),
      .o_busy         (rd_busy),
      .o_stream_frames(stream_frames)
  );

  // ==========================================================================
  // Forward depth path, index 2*ref + eye
  // ==========================================================================
  logic  [3:0] med_valid;
  logic  [3:0] med_ready;
  code_t [3:0] med_code;
  logic  [3:0] med_tag;
  logic  [3:0] med_last;

  logic  [3:0]                 zr_en;
  logic  [3:0][ZSLOT_BITS-1:0] zr_slot;
  logic  [3:0][X_BITS-1:0]     zr_x;
  code_t [3:0]                 zr_code;
  logic  [3:0]                 zr_tag;
  logic  [3:0][ROW_BITS-1:0]   zr_rows;
  logic  [3:0][DIM_BITS-1:0]   zr_cols;
  logic  [3:0][ROW_BITS-1:0]   zr_release;

  for (genvar i = 0; i < 4; i++) begin : g_fwd
    logic                       band_init_done;
    logic [ROW_BITS-1:0]        clr_rows;
    logic [ROW_BITS-1:0]        done_rows;
    logic                       band_ren;
    logic [DBAND_SLOT_BITS-1:0] band_rslot;
    logic [WORD_IDX_BITS-1:0]   band_rword;
    logic [EWORD_BITS-1:0]      band_rdata;
    logic                       band_wen;
    logic [DBAND_SLOT_BITS-1:0] band_wslot;
    logic [WORD_IDX_BITS-1:0]   band_wword;
    logic [EWORD_BITS-1:0]      band_wdata;
    logic                       band_wnext;
    logic [WORD_IDX_BITS-1:0]   band_wnext_word;
    logic                       band_hold;
    logic                       pf_req;
    logic [DBAND_SLOT_BITS-1:0] pf_slot;
    logic [WORD_IDX_BITS-1:0]   pf_word;
    logic                       pf_gnt;
    logic                       pf_rvalid;
    logic [EWORD_BITS-1:0]      pf_rdata;

    fdb_fwd #(
        .INDEX(i)
    ) u_fwd (
        .i_clk            (i_clk),
        .i_rst_n          (i_rst_n),
        .i_bank           (fwd_bank),
        .i_strip          (strip[i/2]),
        .i_dep_valid      (dep_valid[i]),
        .o_dep_ready      (dep_ready[i]),
        .i_dep_data       (dep_data[i]),
        .o_band_drop      (band_drop[i]),
        .o_band_drop_bank (band_drop_bank[i]),
        .i_band_init_done (band_init_done),
        .i_clr_rows       (clr_rows),
        .o_band_ren       (band_ren),
        .o_band_rslot     (band_rslot),
        .o_band_rword     (band_rword),
        .i_band_rdata     (band_rdata),
        .o_band_wen       (band_wen),
        .o_band_wslot     (band_wslot),
        .o_band_wword     (band_wword),
        .o_band_wdata     (band_wdata),
        .o_band_wnext     (band_wnext),
        .o_band_wnext_word(band_wnext_word),
        .i_band_hold      (band_hold),
        .o_done_rows      (done_rows),
        .o_busy           (fwd_busy[i])
    );

    assign fwd_rows[i] = done_rows;

    fdb_dband #(
        .INDEX(i)
    ) u_dband (
        .i_clk           (i_clk),
        .i_rst_n         (i_rst_n),
        .o_init_done     (band_init_done),
        .i_fwd_ren       (band_ren),
        .i_fwd_rslot     (band_rslot),
        .i_fwd_rword     (band_rword),
        .o_fwd_rdata     (band_rdata),
        .i_fwd_wen       (band_wen),
        .i_fwd_wslot     (band_wslot),
        .i_fwd_wword     (band_wword),
        .i_fwd_wdata     (band_wdata),
        .i_fwd_wnext     (band_wnext),
        .i_fwd_wnext_word(band_wnext_word),
        .o_fwd_hold      (band_hold),
        .i_pf_req        (pf_req),
        .i_pf_slot       (pf_slot),
        .i_pf_word       (pf_word),
        .o_pf_gnt        (pf_gnt),
        .o_pf_rvalid     (pf_rvalid),
        .o_pf_rdata      (pf_rdata)
    );

    fdb_median #(
        .INDEX(i)
    ) u_median (
        .i_clk      (i_clk),
        .i_rst_n    (i_rst_n),
        .i_bank     (fwd_bank),
        .i_done_rows(done_rows),
        .o_clr_rows (clr_rows),
        .o_pf_req   (pf_req),
        .o_pf_slot  (pf_slot),
        .o_pf_word  (pf_word),
        .i_pf_gnt   (pf_gnt),
        .i_pf_rvalid(pf_rvalid),
        .i_pf_rdata (pf_rdata),
        .o_med_valid(med_valid[i]),
        .i_med_ready(med_ready[i]),
        .o_med_code (med_code[i]),
        .o_med_tag  (med_tag[i]),
        .o_med_last (med_last[i]),
        .o_busy     (median_busy[i]),
        .o_frames   (median_frames[i])
    );

    fdb_zring #(
        .INDEX(i)
    ) u_zring (
        .i_clk     (i_clk),
        .i_rst_n   (i_rst_n),
        .i_wr_valid(med_valid[i]),
        .o_wr_ready(med_ready[i]),
        .i_wr_code (med_code[i]),
        .i_wr_tag  (med_tag[i]),
        .i_wr_last (med_last[i]),
        .o_rows    (zr_rows[i]),
        .o_cols    (zr_cols[i]),
        .i_release (zr_release[i]),
        .i_rd_en   (zr_en[i]),
        .i_rd_slot (zr_slot[i]),
        .i_rd_x    (zr_x[i]),
        .o_rd_code (zr_code[i]),
        .o_rd_tag  (zr_tag[i]),
        .o_busy    (zring_busy[i])
    );

    assign band_ready[i] = band_init_done;
  end

  // ==========================================================================
  // Texture bands and reverse warpers, reverse index 2*eye + ref
  // ==========================================================================
  fdb_rev_pkg::tex_req_t  [1:0][1:0] tex_req;
  fdb_rev_pkg::tex_rsp_t  [1:0][1:0] tex_rsp;
  fdb_rev_pkg::tex_need_t [1:0][1:0] tex_need;
  logic [1:0][ROW_BITS-1:0]          band_rows;
  logic [1:0][CROW_BITS-1:0]         band_crows;

  logic  [1:0][1:0] rev_valid;
  logic  [1:0][1:0] rev_ready;
  epix_t [1:0][1:0] rev_pix;

  for (genvar r = 0; r < 2; r++) begin : g_tband
    fdb_tband u_tband (
        .i_clk       (i_clk),
        .i_rst_n     (i_rst_n),
        .i_tex_wvalid(tex_wvalid[r]),
        .i_tex_wr    (tex_wr[r]),
        .i_tex_rows  (tex_rows[r]),
        .i_tex_crows (tex_crows[r]),
        .o_lfree     (tex_lfree[r]),
        .o_cfree     (tex_cfree[r]),
        .o_rows      (band_rows[r]),
        .o_crows     (band_crows[r]),
        .i_req       (tex_req[r]),
        .o_rsp       (tex_rsp[r]),
        .i_need      (tex_need[r])
    );
  end

  // ==========================================================================
  // Mesh units and reverse warpers, per eye
  // ==========================================================================
  logic   [1:0][1:0] seed_valid;
  logic   [1:0][1:0] seed_ready;
  mitem_t [1:0][1:0] seed;

  for (genvar e = 0; e < 2; e++) begin : g_eye
    fdb_mesh #(
        .EYE(e)
    ) u_mesh (
        .i_clk           (i_clk),
        .i_rst_n         (i_rst_n),
        .i_bank          (rd_bank),
        .i_knot_valid    (knot_valid[e]),
        .i_knot_data     (knot_data[e]),
        .o_knot_free     (knot_free[e]),
        .o_seed_valid    (seed_valid[e]),
        .i_seed_ready    (seed_ready[e]),
        .o_seed          (seed[e]),
        .o_mesh_flag     (mesh_flag[e]),
        .o_mesh_flag_bank(mesh_flag_bank[e]),
        .o_pace          (mesh_pace[e]),
        .o_pace_bank     (mesh_pace_bank[e]),
        .o_busy          (mesh_busy[e])
    );

    for (genvar r = 0; r < 2; r++) begin : g_ref
      fdb_rev #(
          .INDEX(2 * e + r)
      ) u_rev (
          .i_clk           (i_clk),
          .i_rst_n         (i_rst_n),
          .i_bank          (rev_bank[2*e+r]),
          .i_strip         (strip[r]),
          .i_seed_valid    (seed_valid[e][r]),
          .o_seed_ready    (seed_ready[e][r]),
          .i_seed          (seed[e][r]),
          .o_zr_en         (zr_en[2*r+e]),
          .o_zr_slot       (zr_slot[2*r+e]),
          .o_zr_x          (zr_x[2*r+e]),
          .i_zr_code       (zr_code[2*r+e]),
          .i_zr_tag        (zr_tag[2*r+e]),
          .i_zr_rows       (zr_rows[2*r+e]),
          .i_zr_cols       (zr_cols[2*r+e]),
          .o_zr_release    (zr_release[2*r+e]),
          .o_pix_valid     (rev_valid[e][r]),
          .i_pix_ready     (rev_ready[e][r]),
          .o_pix           (rev_pix[e][r]),
          .o_win_drop      (win_drop[2*e+r]),
          .o_win_drop_bank (win_drop_bank[2*e+r]),
          .o_mesh_drop     (mesh_drop[2*e+r]),
          .o_mesh_drop_bank(mesh_drop_bank[2*e+r]),
          .o_tex_req      (tex_req[r][e]),
          .i_tex_rsp      (tex_rsp[r][e]),
          .o_tex_need     (tex_need[r][e]),
          .i_tex_rows     (band_rows[r]),
          .i_tex_crows    (band_crows[r])
      );

      assign rev_need[2*e+r] = tex_need[r][e].lrow;
    end
  end

  // ==========================================================================
  // Blenders and hole fillers, per eye
  // ==========================================================================
  logic  [1:0] blend_valid;
  logic  [1:0] blend_ready;
  epix_t [1:0] blend_pix;
  logic  [1:0] fill_valid;
  logic  [1:0] fill_ready;
  opix_t [1:0] fill_pix;

  for (genvar e = 0; e < 2; e++) begin : g_back
    fdb_blend #(
        .EYE(e)
    ) u_blend (
        .i_clk      (i_clk),
        .i_rst_n    (i_rst_n),
        .i_bank     (blend_bank[e]),
        .i_pix_valid(rev_valid[e]),
        .o_pix_ready(rev_ready[e]),
        .i_pix      (rev_pix[e]),
        .o_valid    (blend_valid[e]),
        .i_ready    (blend_ready[e]),
        .o_pix      (blend_pix[e])
    );

    fdb_hfill u_hfill (
        .i_clk  (i_clk),
        .i_rst_n(i_rst_n),
        .i_bank (blend_bank[e]),
        .i_valid(blend_valid[e]),
        .o_ready(blend_ready[e]),
        .i_pix  (blend_pix[e]),
        .o_valid(fill_valid[e]),
        .i_ready(fill_ready[e]),
        .o_pix  (fill_pix[e])
    );
  end

  // ==========================================================================
  // Forward side progress
  // ==========================================================================
  // A frame whose rows are all unlit needs no reference row, so its write
  // side can finish before the forward side has read its bank. The write
  // engine holds the release until every read stream and post-filter has
  // finished the frame. A post-filter finishes only after its forward warper
  // has written back the frame's last row.
  assign forward_frames = {median_frames, stream_frames};

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      forward_done_r <= 1'b0;
    end else begin
      forward_done_r <= 1'b1;
      for (int k = 0; k < 13; k++) begin
        if (forward_frames[k] == next_done_seq) begin
          forward_done_r <= 1'b0;
        end
      end
    end
  end

  // ==========================================================================
  // Write engine
  // ==========================================================================
  fdb_wr u_wr (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_bank           (rd_bank),
      .i_bank_complete  (bank_complete),
      .i_valid          (fill_valid),
      .o_ready          (fill_ready),
      .i_pix            (fill_pix),
      .o_wr_awvalid     (o_wr_awvalid),
      .i_wr_awready     (i_wr_awready),
      .o_wr_awid        (o_wr_awid),
      .o_wr_awaddr      (o_wr_awaddr),
      .o_wr_awlen       (o_wr_awlen),
      .o_wr_awsize      (o_wr_awsize),
      .o_wr_awburst     (o_wr_awburst),
      .o_wr_wvalid      (o_wr_wvalid),
      .i_wr_wready      (i_wr_wready),
      .o_wr_wdata       (o_wr_wdata),
      .o_wr_wstrb       (o_wr_wstrb),
      .o_wr_wlast       (o_wr_wlast),
      .i_wr_bvalid      (i_wr_bvalid),
      .o_wr_bready      (o_wr_bready),
      .i_wr_bid         (i_wr_bid),
      .i_wr_bresp       (i_wr_bresp),
      .o_eye_rows       (o_eye_rows),
      .o_eye_seq        (o_eye_seq),
      .o_frame_done     (frame_done),
      .o_frame_done_seq (frame_done_seq),
      .o_next_seq       (next_done_seq),
      .i_fwd_done       (forward_done_r),
      .o_frame_done_bank(frame_done_bank),
      .o_bank_release   (bank_release),
      .o_wr_err         (wr_err),
      .o_wr_err_bank    (wr_err_bank)
  );

  assign o_frame_done = frame_done;

  // ==========================================================================
  // Running row widths
  // ==========================================================================
  if ((1 << (ROW_BITS - 1)) <= ROW_SPAN) begin : g_row_bits_short
    $error("ROW_BITS %0d cannot hold running row distances up to %0d", ROW_BITS, ROW_SPAN);
  end

  if ((1 << (CROW_BITS - 1)) <= CROW_SPAN) begin : g_crow_bits_short
    $error("CROW_BITS %0d cannot hold CbCr row distances up to %0d", CROW_BITS, CROW_SPAN);
  end

  // A luma number halved is its bits CROW_BITS to 1 as a CbCr number.
  if (CROW_BITS >= ROW_BITS) begin : g_crow_bits_wide
    $error("CROW_BITS %0d must be below ROW_BITS %0d", CROW_BITS, ROW_BITS);
  end

  if ((1 << (KNOT_ROW_BITS - 1)) <= KNOT_SLOTS) begin : g_knot_row_bits_short
    $error("KNOT_ROW_BITS %0d cannot hold knot row distances up to %0d", KNOT_ROW_BITS, KNOT_SLOTS);
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================
`ifndef SYNTHESIS
  a_release_once : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    bank_release != 2'b11)
    else $error("both banks released in one cycle");
  a_done_bank : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    frame_done |-> (frame_done_bank == frame_done_seq[0]))
    else $error("frame done bank does not match its sequence number");

  // Every forward-side unit is at most two frames ahead of frame done, and a
  // released frame is behind all of them.
  for (genvar k = 0; k < 13; k++) begin : g_forward_check
    a_forward_ahead : assert property (@(posedge i_clk) disable iff (!i_rst_n)
      SEQ_BITS'(forward_frames[k] - next_done_seq) <= SEQ_BITS'(2))
      else $error("forward unit %0d is behind frame done or too far ahead", k);
    a_release_after_forward : assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (|bank_release) |-> (SEQ_BITS'(forward_frames[k] - frame_done_seq - 1'b1) <= SEQ_BITS'(1)))
      else $error("bank released while forward unit %0d still works on its frame", k);
  end

  // A reverse warper reads its map from its own valid bit until the write
  // engine releases the bank, which follows the frame's last written pixel.
  for (genvar b = 0; b < 2; b++) begin : g_reverse_check
    for (genvar k = 0; k < 4; k++) begin : g_map
      a_reverse_held : assert property (@(posedge i_clk) disable iff (!i_rst_n)
        (bank_reverse[b][k] && !bank_release[b]) |=> bank_reverse[b][k])
        else $error("reverse map valid fell before its bank was released");
      a_reverse_before_bank : assert property (@(posedge i_clk) disable iff (!i_rst_n)
        bank[b].valid |-> bank_reverse[b][k])
        else $error("bank valid without one of its reverse maps");
    end
  end
`endif

endmodule
