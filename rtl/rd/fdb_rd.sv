// ============================================================================
// fdb_rd.sv : reference read engine with reorder buffer
// ============================================================================

module fdb_rd
  import fdb_pkg::*;
#(
    parameter int IDS = RD_OUTSTANDING
) (
    input  logic                                           i_clk,
    input  logic                                           i_rst_n,
    input  bank_t   [              1:0]                    i_bank,
    input  logic    [              1:0]                    i_isp_started,
    input  logic    [              1:0][     SEQ_BITS-1:0] i_isp_frame,
    input  logic    [              1:0][             15:0] i_isp_rows,
    // AXI4 read address
    output logic                                           o_rd_arvalid,
    input  logic                                           i_rd_arready,
    output logic    [   RD_ID_BITS-1:0]                    o_rd_arid,
    output logic    [AXI_ADDR_BITS-1:0]                    o_rd_araddr,
    output logic    [ AXI_LEN_BITS-1:0]                    o_rd_arlen,
    output logic    [              2:0]                    o_rd_arsize,
    output logic    [              1:0]                    o_rd_arburst,
    // AXI4 read data
    input  logic                                           i_rd_rvalid,
    output logic                                           o_rd_rready,
    input  logic    [   RD_ID_BITS-1:0]                    i_rd_rid,
    input  logic    [AXI_DATA_BITS-1:0]                    i_rd_rdata,
    input  logic    [              1:0]                    i_rd_rresp,
    input  logic                                           i_rd_rlast,
    // Depth beats, index 2*ref + eye
    output logic    [              3:0]                    o_dep_valid,
    input  logic    [              3:0]                    i_dep_ready,
    output logic    [              3:0][   DWORD_BITS-1:0] o_dep_data,
    // Texture band writes and row counts, per reference
    output logic    [              1:0]                    o_tex_wvalid,
    output tex_wr_t [              1:0]                    o_tex_wr,
    output logic    [              1:0][     ROW_BITS-1:0] o_tex_rows,
    output logic    [              1:0][    CROW_BITS-1:0] o_tex_crows,
    input  logic    [              1:0][     ROW_BITS-1:0] i_tex_lfree,
    input  logic    [              1:0][    CROW_BITS-1:0] i_tex_cfree,
    // Knot rows, per eye, into space reserved by the mesh unit
    output logic    [              1:0]                    o_mesh_valid,
    output logic    [              1:0][AXI_DATA_BITS-1:0] o_mesh_data,
    input  logic    [              1:0][KNOT_ROW_BITS-1:0] i_mesh_free,
    // Pose entries, in order, into buffer space reserved per reference
    output logic                                           o_pose_valid,
    output logic                                           o_pose_ref,
    output logic                                           o_pose_beat,
    output logic    [AXI_DATA_BITS-1:0]                    o_pose_data,
    output logic                                           o_pose_err,
    input  logic    [              1:0]                    i_pose_free,
    // Status
    output logic                                           o_rd_err,
    output logic                                           o_rd_err_bank,
    output logic                                           o_busy,
    // Frames of each stream whose every burst has been delivered
    output logic    [              8:0][     SEQ_BITS-1:0] o_stream_frames
);

  // ==========================================================================
  // Sizes
  // ==========================================================================
  localparam int STREAMS = 9;
  localparam int STREAM_BITS = 4;
  localparam int REF_STREAMS = 6;
  localparam int PLANE_STREAMS = 8;
  localparam int POSE_STREAM = 8;
  localparam int KIND_LUMA = 0;
  localparam int KIND_CHROMA = 1;
  localparam int KIND_DEPTH = 2;
  localparam int ID_BITS = $clog2(IDS);
  localparam int BEAT_BITS = $clog2(BURST_BEATS);
  localparam int BLOCK_BITS = WORD_IDX_BITS - BEAT_BITS;
  localparam int HALF_BITS = BEAT_BITS - 1;
  localparam int ORDERS = 2 * IDS;
  localparam int ORDER_BITS = $clog2(ORDERS);
  localparam int COUNT_BITS = ORDER_BITS + 1;
  localparam int CONTAINER_BITS = 16;
  localparam int ROB_WIDTH = AXI_DATA_BITS;
  localparam int ROB_DEPTH = ORDERS * BURST_BEATS / 2;
  localparam int DEP_FIFO_BEATS = 64;
  localparam int DEP_USED_BITS = $clog2(DEP_FIFO_BEATS + 1);
  localparam int DEP_FIFOS = 4;

  // ==========================================================================
  // Streams, index 3*ref + plane kind (same as the job plane index), then
  // the knot rows of eye 0 and eye 1, then the pose tables
  // ==========================================================================
  logic [STREAMS-1:0]                    stream_request;
  logic [STREAMS-1:0]                    stream_active;
  logic [STREAMS-1:0]                    stream_grant;
  logic [STREAMS-1:0][AXI_ADDR_BITS-1:0] stream_addr;
  logic [STREAMS-1:0][    BEAT_BITS-1:0] stream_last_beat;
  logic [STREAMS-1:0][   BLOCK_BITS-1:0] stream_block;
  logic [STREAMS-1:0][TEX_SLOT_BITS-1:0] stream_ring;
  logic [STREAMS-1:0]                    stream_row_end;
  logic [STREAMS-1:0]                    stream_bank;
  logic [STREAMS-1:0]                    stream_eof;
  logic [STREAMS-1:0]                    stream_skip;
  logic [STREAMS-1:0][     SEQ_BITS-1:0] stream_issued;

  for (genvar k = 0; k < PLANE_STREAMS; k++) begin : g_stream
    localparam bit MESH = k >= REF_STREAMS;
    localparam int EYE = k - REF_STREAMS;
    localparam int REF = MESH ? 0 : k / 3;
    localparam int KIND = k % 3;
    localparam int PLANE = MESH ? int'(PLANE_E0_M) + EYE : k;
    localparam int RUN_BITS = MESH ? KNOT_ROW_BITS : (KIND == KIND_CHROMA) ? CROW_BITS : ROW_BITS;

    logic [RUN_BITS-1:0] free_limit;

    if (MESH) begin : g_mesh
      assign free_limit = i_mesh_free[EYE];
    end else if (KIND == KIND_LUMA) begin : g_luma
      assign free_limit = i_tex_lfree[REF];
    end else if (KIND == KIND_CHROMA) begin : g_chroma
      assign free_limit = i_tex_cfree[REF];
    end else begin : g_depth
      assign free_limit = '0;
    end

    fdb_rd_stream #(
        .PLANE(PLANE)
    ) u_stream (
        .i_clk        (i_clk),
        .i_rst_n      (i_rst_n),
        .i_bank       (i_bank),
        .i_isp_started(i_isp_started[REF]),
        .i_isp_frame  (i_isp_frame[REF]),
        .i_isp_rows   (i_isp_rows[REF]),
        .i_free       (free_limit),
        .i_grant      (stream_grant[k]),
        .o_request    (stream_request[k]),
        .o_active     (stream_active[k]),
        .o_addr       (stream_addr[k]),
        .o_last_beat  (stream_last_beat[k]),
        .o_word_block (stream_block[k]),
        .o_ring_slot  (stream_ring[k]),
        .o_row_end    (stream_row_end[k]),
        .o_bank       (stream_bank[k]),
        .o_frame_end  (stream_eof[k]),
        .o_skip       (stream_skip[k]),
        .o_frames     (stream_issued[k])
    );
  end

  // A pose burst carries its reference in the ring slot field.
  logic pose_ref;

  fdb_rd_pose u_pose (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_bank     (i_bank),
      .i_free     (i_pose_free),
      .i_grant    (stream_grant[POSE_STREAM]),
      .o_request  (stream_request[POSE_STREAM]),
      .o_active   (stream_active[POSE_STREAM]),
      .o_addr     (stream_addr[POSE_STREAM]),
      .o_last_beat(stream_last_beat[POSE_STREAM]),
      .o_ref      (pose_ref),
      .o_bank     (stream_bank[POSE_STREAM]),
      .o_frame_end(stream_eof[POSE_STREAM]),
      .o_skip     (stream_skip[POSE_STREAM]),
      .o_frames   (stream_issued[POSE_STREAM])
  );

  assign stream_block[POSE_STREAM]   = '0;
  assign stream_ring[POSE_STREAM]    = TEX_SLOT_BITS'(pose_ref);
  assign stream_row_end[POSE_STREAM] = 1'b0;

  // ==========================================================================
  // Arbitration
  // ==========================================================================
  logic [  DEP_FIFOS-1:0][DEP_USED_BITS-1:0] dep_used_r;
  logic [            1:0]                    dep_space;
  logic [    STREAMS-1:0]                    eligible;
  logic [    STREAMS-1:0]                    after_last_r;
  logic [    STREAMS-1:0]                    stream_upper;
  logic [    STREAMS-1:0]                    fits;
  logic                                      one_free;
  logic                                      two_free;
  logic [    STREAMS-1:0]                    candidate;
  logic [    STREAMS-1:0]                    candidate_after;
  logic [    STREAMS-1:0]                    grant_pick;
  logic [STREAM_BITS-1:0]                    grant_index;
  logic                                      grant_any;
  logic [  BEAT_BITS-1:0]                    grant_last;
  logic                                      grant_upper;
  logic                                      grant_row_end;
  logic                                      grant_eof;
  logic [ BLOCK_BITS-1:0]                    grant_block;
  logic [AXI_ADDR_BITS-1:0]                  grant_addr;
  logic [TEX_SLOT_BITS-1:0]                  grant_ring;
  logic                                      grant_bank;
  logic                                      issue_open;
  logic                                      arvalid_r;
  logic [ COUNT_BITS-1:0]                    count_r;
  logic [ ORDER_BITS-1:0]                    alloc_ptr_r;
  logic [ ORDER_BITS-1:0]                    alloc_next;
  logic [        IDS-1:0]                    id_free_r;
  logic [    ID_BITS-1:0]                    id_index;

  // The two warpers of a reference drain at their own pace, so a depth burst
  // waits until the fuller of its two FIFOs can take a whole burst.
  for (genvar r = 0; r < 2; r++) begin : g_dep_space
    assign dep_space[r] =
        (int'(dep_used_r[2*r])   <= DEP_FIFO_BEATS - BURST_BEATS) &&
        (int'(dep_used_r[2*r+1]) <= DEP_FIFO_BEATS - BURST_BEATS);
  end

  always_comb begin
    for (int k = 0; k < STREAMS; k++) begin
      eligible[k] = stream_request[k] && ((k >= REF_STREAMS) || (k % 3 != KIND_DEPTH) ||
                                          dep_space[k/3]);
    end
  end

  // A burst of more than half the beats takes two order entries.
  always_comb begin
    for (int k = 0; k < STREAMS; k++) begin
      stream_upper[k] = stream_last_beat[k][BEAT_BITS-1];
    end
  end

  assign fits = ~stream_upper | {STREAMS{two_free}};

  assign candidate  = eligible & fits;
  assign issue_open = one_free && (id_free_r != '0) && (!arvalid_r || i_rd_arready);

  // Round robin, starting after the last stream granted. The streams after
  // it are kept as a mask, so the lowest candidate above the mask, or else
  // the lowest candidate, is found without a rotation.
  function automatic logic [STREAMS-1:0] lowest_one(input logic [STREAMS-1:0] value);
    return value & ~(value - 1'b1);
  endfunction

  function automatic logic [STREAMS-1:0] streams_after(input logic [STREAMS-1:0] pick);
    logic [STREAMS-1:0] after;
    after = '0;
    for (int k = 1; k < STREAMS; k++) begin
      after[k] = after[k-1] || pick[k-1];
    end
    return after;
  endfunction

  assign candidate_after = candidate & after_last_r;
  assign grant_pick      = (candidate_after != '0) ? lowest_one(candidate_after) :
                                                     lowest_one(candidate);
  assign grant_any       = (candidate != '0) && issue_open;

  always_comb begin
    grant_index = '0;
    for (int k = 0; k < STREAMS; k++) begin
      if (grant_pick[k]) begin
        grant_index = grant_index | STREAM_BITS'(k);
      end
    end
  end

  always_comb begin
    stream_grant = '0;
    stream_grant[grant_index] = grant_any;
  end

  // The burst fields are taken from the one-hot pick, which is sooner than the
  // encoded index and never selects past the last stream.
  always_comb begin
    grant_addr  = '0;
    grant_last  = '0;
    grant_block = '0;
    grant_ring  = '0;
    for (int k = 0; k < STREAMS; k++) begin
      grant_addr  = grant_addr | (stream_addr[k] & {AXI_ADDR_BITS{grant_pick[k]}});
      grant_last  = grant_last | (stream_last_beat[k] & {BEAT_BITS{grant_pick[k]}});
      grant_block = grant_block | (stream_block[k] & {BLOCK_BITS{grant_pick[k]}});
      grant_ring  = grant_ring | (stream_ring[k] & {TEX_SLOT_BITS{grant_pick[k]}});
    end
  end

  assign grant_upper   = |(grant_pick & stream_upper);
  assign grant_row_end = |(grant_pick & stream_row_end);
  assign grant_eof     = |(grant_pick & stream_eof);
  assign grant_bank    = |(grant_pick & stream_bank);
  assign alloc_next    = alloc_ptr_r + 1'b1;

  // Lowest free ID
  always_comb begin
    id_index = '0;
    for (int i = IDS - 1; i >= 0; i--) begin
      if (id_free_r[i]) begin
        id_index = ID_BITS'(i);
      end
    end
  end

  // ==========================================================================
  // Read address channel
  // ==========================================================================
  logic [      ID_BITS-1:0] arid_r;
  logic [AXI_ADDR_BITS-1:0] araddr_r;
  logic [    BEAT_BITS-1:0] arlast_r;
  logic                     armesh_r;
  logic                     arpose_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      arvalid_r    <= 1'b0;
      after_last_r <= '0;
    end else begin
      if (grant_any) begin
        arvalid_r    <= 1'b1;
        after_last_r <= streams_after(grant_pick);
      end else if (i_rd_arready) begin
        arvalid_r <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (grant_any) begin
      arid_r   <= id_index;
      araddr_r <= grant_addr;
      arlast_r <= grant_last;
      armesh_r <= (int'(grant_index) >= REF_STREAMS) && (int'(grant_index) < PLANE_STREAMS);
      arpose_r <= int'(grant_index) == POSE_STREAM;
    end
  end

  // ARVALID and RREADY are gated with the reset, because their registers
  // clear only at the edge that ends the first reset cycle.
  assign o_rd_arvalid = arvalid_r && i_rst_n;
  assign o_rd_arid    = RD_ID_BITS'(arid_r);
  assign o_rd_araddr  = araddr_r;
  assign o_rd_arlen   = AXI_LEN_BITS'(arlast_r);
  assign o_rd_arsize  = AXI_SIZE_32B;
  assign o_rd_arburst = AXI_BURST_INCR;

  // ==========================================================================
  // Order table
  // ==========================================================================
  // Entry e owns beats 4e to 4e + 3 of the reorder RAM. A burst of five to
  // eight beats takes the next two entries, and its row end goes with the
  // upper one. The free entries at the allocation pointer are written in
  // every cycle and a grant keeps them by moving the pointer, so the write
  // enables wait neither for ARREADY nor for the burst length.
  logic [  STREAM_BITS-1:0] meta_stream_r [ORDERS];
  logic [    HALF_BITS-1:0] meta_last_r   [ORDERS];
  logic                     meta_upper_r  [ORDERS];
  logic [   BLOCK_BITS-1:0] meta_block_r  [ORDERS];
  logic [TEX_SLOT_BITS-1:0] meta_ring_r   [ORDERS];
  logic                     meta_row_end_r[ORDERS];
  logic                     meta_eof_r    [ORDERS];
  logic                     meta_bank_r   [ORDERS];

  always_ff @(posedge i_clk) begin
    if (one_free) begin
      meta_stream_r [alloc_ptr_r] <= grant_index;
      meta_last_r   [alloc_ptr_r] <= grant_upper ? '1 : grant_last[HALF_BITS-1:0];
      meta_upper_r  [alloc_ptr_r] <= 1'b0;
      meta_block_r  [alloc_ptr_r] <= grant_block;
      meta_ring_r   [alloc_ptr_r] <= grant_ring;
      meta_row_end_r[alloc_ptr_r] <= grant_row_end && !grant_upper;
      meta_eof_r    [alloc_ptr_r] <= grant_eof && !grant_upper;
      meta_bank_r   [alloc_ptr_r] <= grant_bank;
    end
    if (two_free) begin
      meta_stream_r [alloc_next] <= grant_index;
      meta_last_r   [alloc_next] <= grant_last[HALF_BITS-1:0];
      meta_upper_r  [alloc_next] <= 1'b1;
      meta_block_r  [alloc_next] <= grant_block;
      meta_ring_r   [alloc_next] <= grant_ring;
      meta_row_end_r[alloc_next] <= grant_row_end;
      meta_eof_r    [alloc_next] <= grant_eof;
      meta_bank_r   [alloc_next] <= grant_bank;
    end
  end

  // ==========================================================================
  // Read data channel
  // ==========================================================================
  logic                  rready_r;
  logic                  beat_valid_r;
  logic [   ID_BITS-1:0] beat_id_r;
  logic                  beat_last_r;
  logic                  beat_err_r;
  logic [ ROB_WIDTH-1:0] beat_data_r;
  logic [ORDER_BITS-1:0] id_lower_r   [IDS];
  logic [ORDER_BITS-1:0] id_upper_r   [IDS];
  logic [ BEAT_BITS-1:0] fill_beat_r  [IDS];
  logic [       IDS-1:0] id_err_r;
  logic [ BEAT_BITS-1:0] beat_fill;
  logic [ORDER_BITS-1:0] beat_entry;
  logic                  beat_err_any;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rready_r     <= 1'b0;
      beat_valid_r <= 1'b0;
    end else begin
      rready_r     <= 1'b1;
      beat_valid_r <= i_rd_rvalid && rready_r;
    end
  end

  always_ff @(posedge i_clk) begin
    beat_id_r   <= ID_BITS'(i_rd_rid);
    beat_last_r <= i_rd_rlast;
    beat_err_r  <= (i_rd_rresp != AXI_RESP_OKAY);
    beat_data_r <= i_rd_rdata;
  end

  // Written for the lowest free ID in every cycle, like the order table
  always_ff @(posedge i_clk) begin
    if (id_free_r != '0) begin
      id_lower_r[id_index] <= alloc_ptr_r;
      id_upper_r[id_index] <= alloc_next;
    end
  end

  assign o_rd_rready  = rready_r && i_rst_n;
  assign beat_fill    = fill_beat_r[beat_id_r];
  assign beat_entry   = beat_fill[BEAT_BITS-1] ? id_upper_r[beat_id_r] : id_lower_r[beat_id_r];
  assign beat_err_any = id_err_r[beat_id_r] || beat_err_r;

  // ==========================================================================
  // Reorder RAM
  // ==========================================================================
  logic [ORDER_BITS-1:0] retire_ptr_r;
  logic [ HALF_BITS-1:0] retire_beat_r;

  // A kept copy of the retire pointer selects the retire test alone, so the
  // entry count is not held up by the pointer's output selects.
  (* keep *)logic [ORDER_BITS-1:0] retire_test_r;
  logic                  retire_fire;
  logic                  retire_last;
  logic [ ROB_WIDTH-1:0] rob_rdata;

  fdb_ram_1r1w #(
      .WIDTH(ROB_WIDTH),
      .DEPTH(ROB_DEPTH)
  ) u_rob (
      .i_clk  (i_clk),
      .i_wen  (beat_valid_r),
      .i_waddr({beat_entry, beat_fill[HALF_BITS-1:0]}),
      .i_wdata(beat_data_r),
      .i_ren  (retire_fire),
      .i_raddr({retire_ptr_r, retire_beat_r}),
      .o_rdata(rob_rdata)
  );

  // ==========================================================================
  // ID and entry state
  // ==========================================================================
  // An ID is free again in the cycle after its RLAST beat is registered. Its
  // entries are marked done together, with the error flag of the whole burst,
  // and retire in allocation order.
  logic [   ORDERS-1:0] done_r;
  logic [   ORDERS-1:0] err_r;
  logic [COUNT_BITS-1:0] count_keep;
  logic [COUNT_BITS-1:0] count_one;
  logic [COUNT_BITS-1:0] count_two;
  logic [           1:0] room_r;
  logic [           1:0] room_nxt;

  // Room for one and for two entries
  function automatic logic [1:0] room_of(input logic [COUNT_BITS-1:0] count);
    return {int'(count) <= ORDERS - 2, int'(count) < ORDERS};
  endfunction

  // The entry count and its room flags are formed for each outcome of the
  // grant before the pick selects one, to keep the adder off the arbiter.
  assign count_keep = count_r - COUNT_BITS'(retire_fire && retire_last);
  assign count_one  = count_keep + COUNT_BITS'(1);
  assign count_two  = count_keep + COUNT_BITS'(2);
  assign room_nxt   = !grant_any ? room_of(count_keep) :
                      grant_upper ? room_of(count_two) : room_of(count_one);
  assign one_free   = room_r[0];
  assign two_free   = room_r[1];

  assign retire_fire = done_r[retire_test_r];
  assign retire_last = (retire_beat_r == meta_last_r[retire_test_r]);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      alloc_ptr_r   <= '0;
      retire_ptr_r  <= '0;
      retire_test_r <= '0;
      retire_beat_r <= '0;
      count_r       <= '0;
      room_r        <= '1;
      id_free_r     <= '1;
      id_err_r      <= '0;
      done_r        <= '0;
      err_r         <= '0;
      for (int i = 0; i < IDS; i++) begin
        fill_beat_r[i] <= '0;
      end
    end else begin
      if (grant_any) begin
        alloc_ptr_r         <= grant_upper ? alloc_next + 1'b1 : alloc_next;
        id_free_r[id_index] <= 1'b0;
        id_err_r[id_index]  <= 1'b0;
      end

      if (beat_valid_r) begin
        fill_beat_r[beat_id_r] <= beat_last_r ? '0 : beat_fill + 1'b1;
        id_err_r[beat_id_r]    <= beat_err_any;
        if (beat_last_r) begin
          id_free_r[beat_id_r]          <= 1'b1;
          done_r[id_lower_r[beat_id_r]] <= 1'b1;
          err_r[id_lower_r[beat_id_r]]  <= beat_err_any;
          if (beat_fill[BEAT_BITS-1]) begin
            done_r[id_upper_r[beat_id_r]] <= 1'b1;
            err_r[id_upper_r[beat_id_r]]  <= beat_err_any;
          end
        end
      end

      if (retire_fire) begin
        retire_beat_r <= retire_last ? '0 : retire_beat_r + 1'b1;
        if (retire_last) begin
          retire_ptr_r         <= retire_ptr_r + 1'b1;
          retire_test_r        <= retire_ptr_r + 1'b1;
          done_r[retire_ptr_r] <= 1'b0;
        end
      end

      count_r <= !grant_any ? count_keep : grant_upper ? count_two : count_one;
      room_r  <= room_nxt;
    end
  end

  // ==========================================================================
  // Retire stage
  // ==========================================================================
  logic                     out_valid_r;
  logic [  STREAM_BITS-1:0] out_stream_r;
  logic [WORD_IDX_BITS-1:0] out_word_r;
  logic [TEX_SLOT_BITS-1:0] out_ring_r;
  logic                     out_row_last_r;
  logic                     out_eof_r;
  logic                     out_bank_r;
  logic                     out_err_r;
  logic                     out_first_r;
  logic [    ROB_WIDTH-1:0] out_samples;
  logic [  STREAM_BITS-1:0] out_ref;
  logic [  STREAM_BITS-1:0] out_kind;
  logic                     out_mesh;
  logic                     out_pose;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      out_valid_r <= 1'b0;
    end else begin
      out_valid_r <= retire_fire;
    end
  end

  always_ff @(posedge i_clk) begin
    out_stream_r   <= meta_stream_r[retire_ptr_r];
    out_word_r     <= {meta_block_r[retire_ptr_r], meta_upper_r[retire_ptr_r], retire_beat_r};
    out_ring_r     <= meta_ring_r[retire_ptr_r];
    out_row_last_r <= meta_row_end_r[retire_ptr_r] && retire_last;
    out_eof_r      <= meta_eof_r[retire_ptr_r] && retire_last;
    out_bank_r     <= meta_bank_r[retire_ptr_r];
    out_err_r      <= err_r[retire_ptr_r];
    out_first_r    <= (retire_beat_r == '0) && !meta_upper_r[retire_ptr_r];
  end

  // A burst with any error response is delivered as zeros from its first beat.
  assign out_samples = out_err_r ? '0 : rob_rdata;

  // Knot beats take kind 3 and pose beats kind 4, which no reference plane has.
  always_comb begin
    out_ref  = '0;
    out_kind = out_stream_r;
    out_mesh = (int'(out_stream_r) >= REF_STREAMS) && (int'(out_stream_r) < PLANE_STREAMS);
    out_pose = int'(out_stream_r) == POSE_STREAM;
    if (out_pose) begin
      out_ref  = STREAM_BITS'(out_ring_r[0]);
      out_kind = STREAM_BITS'(4);
    end else if (out_mesh) begin
      out_ref  = STREAM_BITS'(out_stream_r[0]);
      out_kind = STREAM_BITS'(3);
    end else if (int'(out_stream_r) >= 3) begin
      out_ref  = STREAM_BITS'(1);
      out_kind = out_stream_r - STREAM_BITS'(3);
    end
  end

  // ==========================================================================
  // Depth FIFOs
  // ==========================================================================
  logic [ DEP_FIFOS-1:0]                    dep_push;
  logic [ DEP_FIFOS-1:0]                    dep_empty;
  logic [DWORD_BITS-1:0]                    dep_beat;
  logic [           1:0]                    dep_grant;
  logic [           1:0][DEP_USED_BITS-1:0] dep_reserve_r;

  always_comb begin
    for (int i = 0; i < WORD_PIX; i++) begin
      dep_beat[i*DEPTH_BITS+:DEPTH_BITS] = out_samples[i*CONTAINER_BITS+:DEPTH_BITS];
    end
  end

  assign dep_grant[0] = stream_grant[KIND_DEPTH];
  assign dep_grant[1] = stream_grant[3+KIND_DEPTH];

  // A grant's reservation is counted one cycle late, to keep the arbiter off
  // the counter adders. The stale count can admit no extra burst, because the
  // depth stream of a reference does not request in the two cycles after its
  // grant.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      dep_reserve_r <= '0;
    end else begin
      for (int r = 0; r < 2; r++) begin
        dep_reserve_r[r] <= dep_grant[r] ?
            DEP_USED_BITS'(stream_last_beat[3*r+KIND_DEPTH]) + 1'b1 : '0;
      end
    end
  end

  for (genvar d = 0; d < DEP_FIFOS; d++) begin : g_dep
    assign dep_push[d] = out_valid_r && (int'(out_kind) == KIND_DEPTH) && (int'(out_ref) == d / 2);

    fdb_rd_dfifo #(
        .WIDTH(DWORD_BITS),
        .DEPTH(DEP_FIFO_BEATS)
    ) u_fifo (
        .i_clk  (i_clk),
        .i_rst_n(i_rst_n),
        .i_valid(dep_push[d]),
        .i_data (dep_beat),
        .o_valid(o_dep_valid[d]),
        .i_ready(i_dep_ready[d]),
        .o_data (o_dep_data[d]),
        .o_empty(dep_empty[d])
    );

    // Reserved beats: granted bursts not yet taken by the warper
    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        dep_used_r[d] <= '0;
      end else begin
        dep_used_r[d] <= dep_used_r[d] + dep_reserve_r[d/2]
                       - DEP_USED_BITS'(o_dep_valid[d] && i_dep_ready[d]);
      end
    end
  end

  // ==========================================================================
  // Texture writes and row counts
  // ==========================================================================
  logic    [           1:0]                tex_valid_r;
  tex_wr_t [           1:0]                tex_wr_r;
  logic    [           1:0]                row_done_r;
  logic    [           1:0]                crow_done_r;
  logic    [           1:0][ ROW_BITS-1:0] rows_r;
  logic    [           1:0][CROW_BITS-1:0] crows_r;
  logic    [TWORD_BITS-1:0]                tex_beat;

  always_comb begin
    for (int i = 0; i < WORD_PIX; i++) begin
      tex_beat[i*PIX_BITS+:PIX_BITS] = out_samples[i*CONTAINER_BITS+:PIX_BITS];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      tex_valid_r <= '0;
      row_done_r  <= '0;
      crow_done_r <= '0;
      rows_r      <= '0;
      crows_r     <= '0;
    end else begin
      for (int r = 0; r < 2; r++) begin
        tex_valid_r[r] <= out_valid_r && (int'(out_ref) == r) &&
                          ((int'(out_kind) == KIND_LUMA) || (int'(out_kind) == KIND_CHROMA));
        row_done_r[r]  <= out_valid_r && out_row_last_r && (int'(out_ref) == r) &&
                          (int'(out_kind) == KIND_LUMA);
        crow_done_r[r] <= out_valid_r && out_row_last_r && (int'(out_ref) == r) &&
                          (int'(out_kind) == KIND_CHROMA);
        rows_r[r] <= rows_r[r] + ROW_BITS'(row_done_r[r]);
        crows_r[r] <= crows_r[r] + CROW_BITS'(crow_done_r[r]);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int r = 0; r < 2; r++) begin
      tex_wr_r[r].chroma <= (int'(out_kind) == KIND_CHROMA);
      tex_wr_r[r].slot   <= out_ring_r;
      tex_wr_r[r].word   <= out_word_r;
      tex_wr_r[r].data   <= tex_beat;
    end
  end

  // Rows count one cycle after their last write, once it is in the band.
  assign o_tex_wvalid = tex_valid_r;
  assign o_tex_wr     = tex_wr_r;
  assign o_tex_rows   = rows_r;
  assign o_tex_crows  = crows_r;

  // ==========================================================================
  // Knot and pose beats
  // ==========================================================================
  // Both eyes and the pose tables share the data register, because one beat
  // retires per clock. A failed pose burst therefore reads as zeros too, and
  // its error flag goes with every beat.
  logic [              1:0] mesh_valid_r;
  logic [AXI_DATA_BITS-1:0] wide_data_r;
  logic                     pose_valid_r;
  logic                     pose_ref_r;
  logic                     pose_beat_r;
  logic                     pose_err_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      mesh_valid_r <= '0;
      pose_valid_r <= 1'b0;
    end else begin
      for (int e = 0; e < 2; e++) begin
        mesh_valid_r[e] <= out_valid_r && out_mesh && (int'(out_ref) == e);
      end
      pose_valid_r <= out_valid_r && out_pose;
    end
  end

  always_ff @(posedge i_clk) begin
    wide_data_r <= out_samples;
    pose_ref_r  <= out_ref[0];
    pose_beat_r <= out_word_r[0];
    pose_err_r  <= out_err_r;
  end

  assign o_mesh_valid = mesh_valid_r;
  assign o_mesh_data  = {2{wide_data_r}};
  assign o_pose_valid = pose_valid_r;
  assign o_pose_ref   = pose_ref_r;
  assign o_pose_beat  = pose_beat_r;
  assign o_pose_data  = wide_data_r;
  assign o_pose_err   = pose_err_r;

  // ==========================================================================
  // Frame counts
  // ==========================================================================
  // A stream counts a frame in the cycle after the last beat of the frame's
  // last burst is delivered. Entries retire in request order, so every
  // burst of the frame has had its RLAST handshake by then and its error
  // pulse has been raised. A frame that issues no burst (mesh or strips
  // disabled) is marked at its start and counted once the frames before it
  // are. The banks keep a stream at most two frames ahead of its count, so
  // one mark per bank suffices.
  logic                                 eof_valid_r;
  logic [STREAM_BITS-1:0]               eof_stream_r;
  logic [    STREAMS-1:0][SEQ_BITS-1:0] delivered_r;
  logic [    STREAMS-1:0][         1:0] skip_r;
  logic [    STREAMS-1:0]               eof_take;
  logic [    STREAMS-1:0]               skip_take;
  logic [    STREAMS-1:0]               behind;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      eof_valid_r <= 1'b0;
    end else begin
      eof_valid_r <= out_valid_r && out_eof_r;
    end
  end

  always_ff @(posedge i_clk) begin
    eof_stream_r <= out_stream_r;
  end

  always_comb begin
    for (int k = 0; k < STREAMS; k++) begin
      eof_take[k]  = eof_valid_r && (int'(eof_stream_r) == k);
      behind[k]    = delivered_r[k] != stream_issued[k];
      skip_take[k] = !eof_take[k] && behind[k] && skip_r[k][delivered_r[k][0]];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      delivered_r <= '0;
      skip_r      <= '0;
    end else begin
      for (int k = 0; k < STREAMS; k++) begin
        if (eof_take[k] || skip_take[k]) begin
          delivered_r[k] <= delivered_r[k] + 1'b1;
        end
        if (skip_take[k]) begin
          skip_r[k][delivered_r[k][0]] <= 1'b0;
        end
        if (stream_skip[k]) begin
          skip_r[k][stream_issued[k][0]] <= 1'b1;
        end
      end
    end
  end

  assign o_stream_frames = delivered_r;

  // ==========================================================================
  // Errors and status
  // ==========================================================================
  logic err_pulse_r;
  logic err_bank_r;
  logic busy_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      err_pulse_r <= 1'b0;
      err_bank_r  <= 1'b0;
      busy_r      <= 1'b0;
    end else begin
      err_pulse_r <= out_valid_r && out_first_r && out_err_r;
      if (out_valid_r && out_first_r && out_err_r) begin
        err_bank_r <= out_bank_r;
      end
      busy_r <= (|stream_active) || (count_r != '0) || out_valid_r ||
                (|tex_valid_r) || (|row_done_r) || (|crow_done_r) || !(&dep_empty) ||
                (|mesh_valid_r) || pose_valid_r || (|behind);
    end
  end

  assign o_rd_err      = err_pulse_r;
  assign o_rd_err_bank = err_bank_r;
  assign o_busy        = busy_r;

  // ==========================================================================
  // Assertions
  // ==========================================================================
`ifndef SYNTHESIS
  logic [ORDER_BITS-1:0] beat_age;
  logic [ BEAT_BITS-1:0] id_last_r[IDS];

  assign beat_age = beat_entry - retire_ptr_r;

  always_ff @(posedge i_clk) begin
    if (grant_any) begin
      id_last_r[id_index] <= grant_last;
    end
  end

  a_ar_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (o_rd_arvalid && !i_rd_arready) |=>
      (o_rd_arvalid && $stable(
      o_rd_arid
  ) && $stable(
      o_rd_araddr
  ) && $stable(
      o_rd_arlen
  )))
  else $error("read address changed before it was accepted");
  a_ar_burst :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_rd_arvalid |-> ((o_rd_araddr[7:0] == '0) &&
                      ((o_rd_arlen == AXI_LEN_BITS'(BURST_BEATS - 1)) ||
                       (o_rd_arlen == AXI_LEN_BITS'(BURST_BEATS / 2 - 1)) ||
                       (armesh_r && o_rd_arlen < AXI_LEN_BITS'(BURST_BEATS)) ||
                       (arpose_r && o_rd_arlen[0] && o_rd_arlen < AXI_LEN_BITS'(BURST_BEATS)))))
  else $error("burst not aligned to 256 bytes or of an unexpected length");
  a_ar_id_busy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_rd_arvalid |-> !id_free_r[o_rd_arid])
  else $error("read address issued with a free ID");
  a_entry_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) int'(count_r) <= ORDERS)
  else $error("more order entries held than the table has");
  a_entry_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) room_r == room_of(count_r))
  else $error("room flags differ from the entry count");
  a_beat_id :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    beat_valid_r |-> (!id_free_r[beat_id_r] && (COUNT_BITS'(beat_age) < count_r) &&
                      !done_r[beat_entry]))
  else $error("read beat for an ID with no burst outstanding");
  a_beat_last :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    beat_valid_r |-> (beat_last_r == (beat_fill == id_last_r[beat_id_r])))
  else $error("RLAST does not match the burst length");
  a_dep_used :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (int'(dep_used_r[0]) <= DEP_FIFO_BEATS) && (int'(dep_used_r[1]) <= DEP_FIFO_BEATS) &&
    (int'(dep_used_r[2]) <= DEP_FIFO_BEATS) && (int'(dep_used_r[3]) <= DEP_FIFO_BEATS))
  else $error("depth reservation beyond the FIFO");
  // The masked pick against a rotating search from the last grant
  logic [STREAM_BITS-1:0] last_grant_r;
  logic [STREAM_BITS-1:0] rotated_index;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      last_grant_r <= STREAM_BITS'(STREAMS - 1);
    end else if (grant_any) begin
      last_grant_r <= grant_index;
    end
  end

  always_comb begin
    int  position;
    logic found;
    found         = 1'b0;
    rotated_index = '0;
    for (int offset = 1; offset <= STREAMS; offset++) begin
      position = int'(last_grant_r) + offset;
      if (position >= STREAMS) begin
        position = position - STREAMS;
      end
      if (!found && candidate[position]) begin
        found         = 1'b1;
        rotated_index = STREAM_BITS'(position);
      end
    end
  end

  a_round_robin :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (candidate != '0) |-> (grant_index == rotated_index) && $onehot(grant_pick))
  else $error("round robin picked stream %0d, not %0d", grant_index, rotated_index);
  a_retire_copy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) retire_test_r == retire_ptr_r)
  else $error("retire pointer copy differs");
  a_one_grant :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(stream_grant))
  else $error("more than one stream granted");
  a_no_rready_in_reset :
  assert property (@(posedge i_clk) !i_rst_n |=> (!o_rd_rready && !o_rd_arvalid))
  else $error("read channel active during reset");
  a_quiet_in_reset :
  assert property (@(posedge i_clk) !i_rst_n |-> (!o_rd_rready && !o_rd_arvalid))
  else $error("read valid or ready high in a reset cycle");

  // Frame counts against the frames issued, and the marks of frames without bursts
  for (genvar k = 0; k < STREAMS; k++) begin : g_count_check
    a_count_behind :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      SEQ_BITS'(stream_issued[k] - delivered_r[k]) <= SEQ_BITS'(2))
    else $error("stream %0d issued more than two frames past its count", k);
    a_end_in_order :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      eof_take[k] |-> (behind[k] && !skip_r[k][delivered_r[k][0]]))
    else $error("stream %0d ended a frame while an earlier one was uncounted", k);
    a_skip_free :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      stream_skip[k] |-> !skip_r[k][stream_issued[k][0]])
    else $error("stream %0d marked a frame over an uncounted mark", k);
  end
`endif

endmodule
