// ============================================================================
// fdb_top_copy.sv : copy-engine stand-in for harness self-test
// ============================================================================

// Copies reference r to eye r row by row, one burst at a time, behind the
// fdb_top ports. It exists only to exercise the harness. The plusarg +fault=N
// plants one fault so that a harness check can be seen to fire.

module fdb_proj
  import fdb_pkg::*;
#(
    parameter int TAG_BITS = 1,
    parameter int INDEX    = 0,
    parameter int MESH     = 0
) (
    input  logic                       i_clk,
    input  logic                       i_rst_n,
    input  map_t                       i_map,
    input  logic                       i_row_valid,
    input  logic        [  Y_BITS-1:0] i_row_y,
    input  logic                       i_valid,
    input  logic        [  X_BITS-1:0] i_x,
    input  code_t                      i_code,
    input  logic        [TAG_BITS-1:0] i_tag,
    output logic                       o_valid,
    output logic                       o_ok,
    output pos_t                       o_u,
    output pos_t                       o_v,
    output logic signed [MAP_BITS-1:0] o_w,
    output code_t                      o_code,
    output logic        [  X_BITS-1:0] o_x,
    output logic        [  Y_BITS-1:0] o_y,
    output logic        [TAG_BITS-1:0] o_tag
);

  int fault;
  initial if (!$value$plusargs("fault=%d", fault)) fault = 0;

  logic [Y_BITS-1:0] row_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_valid <= 1'b0;
      row_r   <= '0;
    end else begin
      if (i_row_valid) row_r <= i_row_y;
      o_valid <= i_valid;
      o_ok    <= 1'b1;
      o_u     <= pos_t'({i_x, 8'd0}) + ((fault == 5 && i_x == 7) ? pos_t'(16) : pos_t'(0));
      o_v     <= pos_t'({row_r, 8'd0});
      o_w     <= '0;
      o_code  <= i_code;
      o_x     <= i_x;
      o_y     <= row_r;
      o_tag   <= i_tag;
    end
  end

endmodule

module fdb_top
  import fdb_pkg::*;
(
    input  logic               i_clk,
    input  logic               i_rst_n,
    input  logic               i_csr_awvalid,
    output logic               o_csr_awready,
    input  logic [ 11:0]       i_csr_awaddr,
    input  logic [  2:0]       i_csr_awprot,
    input  logic               i_csr_wvalid,
    output logic               o_csr_wready,
    input  logic [ 31:0]       i_csr_wdata,
    input  logic [  3:0]       i_csr_wstrb,
    output logic               o_csr_bvalid,
    input  logic               i_csr_bready,
    output logic [  1:0]       o_csr_bresp,
    input  logic               i_csr_arvalid,
    output logic               o_csr_arready,
    input  logic [ 11:0]       i_csr_araddr,
    input  logic [  2:0]       i_csr_arprot,
    output logic               o_csr_rvalid,
    input  logic               i_csr_rready,
    output logic [ 31:0]       o_csr_rdata,
    output logic [  1:0]       o_csr_rresp,
    output logic               o_rd_arvalid,
    input  logic               i_rd_arready,
    output logic [  4:0]       o_rd_arid,
    output logic [ 39:0]       o_rd_araddr,
    output logic [  7:0]       o_rd_arlen,
    output logic [  2:0]       o_rd_arsize,
    output logic [  1:0]       o_rd_arburst,
    input  logic               i_rd_rvalid,
    output logic               o_rd_rready,
    input  logic [  4:0]       i_rd_rid,
    input  logic [255:0]       i_rd_rdata,
    input  logic [  1:0]       i_rd_rresp,
    input  logic               i_rd_rlast,
    output logic               o_wr_awvalid,
    input  logic               i_wr_awready,
    output logic [  0:0]       o_wr_awid,
    output logic [ 39:0]       o_wr_awaddr,
    output logic [  7:0]       o_wr_awlen,
    output logic [  2:0]       o_wr_awsize,
    output logic [  1:0]       o_wr_awburst,
    output logic               o_wr_wvalid,
    input  logic               i_wr_wready,
    output logic [255:0]       o_wr_wdata,
    output logic [ 31:0]       o_wr_wstrb,
    output logic               o_wr_wlast,
    input  logic               i_wr_bvalid,
    output logic               o_wr_bready,
    input  logic [  0:0]       i_wr_bid,
    input  logic [  1:0]       i_wr_bresp,
    input  logic [  1:0]       i_isp_frame_start,
    input  logic [  1:0]       i_isp_row_done,
    output logic [  1:0][15:0] o_eye_rows,
    output logic [  1:0][15:0] o_eye_seq,
    output logic               o_frame_done,
    output logic               o_irq
);

  int fault;
  initial if (!$value$plusargs("fault=%d", fault)) fault = 0;

  // ==========================================================================
  // Registers
  // ==========================================================================
  logic [31:0] stage[64:191];
  logic [3:0] irq_status, irq_enable;
  logic [ 7:0] err_flags;
  logic [15:0] job_seq;
  logic [31:0] cnt_rd_err, cnt_wr_err, cnt_frames, cnt_refused;

  logic [ 1:0]       isp_started;
  logic [ 1:0][15:0] isp_frame;
  logic [ 1:0][14:0] isp_rows;

  // job queue: size, ISP frames, plane addresses and strides, seq
  logic [31:0]       q_size      [4];
  logic [31:0]       q_isp       [4];
  logic [39:0]       q_addr      [4] [10];
  logic [31:0]       q_stride    [4] [10];
  logic [15:0]       q_seq       [4];
  logic [ 2:0]       q_count;
  logic [ 1:0]       q_head;

  logic [21:0]       done_fifo   [4];
  logic [ 2:0]       done_count;
  logic [ 1:0]       done_head;

  logic              busy;
  logic bvalid_r, rvalid_r;
  logic [31:0] rdata_r;
  logic [ 1:0] rresp_r;

  typedef enum logic [3:0] {
    S_IDLE,
    S_READY,
    S_AR,
    S_R,
    S_FEED,
    S_AW,
    S_W,
    S_B,
    S_NEXT,
    S_DONE,
    S_HANG
  } state_e;

  state_e state;

  logic push_accept, job_pop, done_push, done_pop;
  assign push_accept = o_csr_awready && i_csr_awaddr == 12'h008 && i_csr_wdata[0] && q_count != 3'd4;
  assign done_pop    = o_csr_awready && i_csr_awaddr == 12'h008 && i_csr_wdata[2] && done_count != 3'd0;
  assign job_pop = state == S_DONE;
  assign done_push = state == S_DONE && done_count != 3'd4;

  assign o_csr_awready = i_rst_n && i_csr_awvalid && i_csr_wvalid && !bvalid_r;
  assign o_csr_wready = o_csr_awready;
  assign o_csr_bvalid = i_rst_n && bvalid_r;
  assign o_csr_bresp = 2'b00;
  assign o_csr_arready = i_rst_n && !rvalid_r;
  assign o_csr_rvalid = i_rst_n && rvalid_r;
  assign o_csr_rdata = rdata_r;
  assign o_csr_rresp = rresp_r;
  assign o_irq = i_rst_n && |(irq_status & irq_enable);

  function automatic logic [32:0] read_reg(input logic [11:0] addr);
    logic [31:0] value;
    logic        mapped;
    value  = '0;
    mapped = 1'b1;
    case (addr)
      12'h000: value = FDB_ID;
      12'h004: value = {4'd0, 4'(DEPTH_BITS), 8'(BAND), 16'(MAX_WIDTH)};
      12'h008: value = '0;
      12'h00C:
      value = {24'd0, done_count != 0, 2'b00, !busy && q_count == 0, q_count == 4, q_count};
      12'h010: value = {28'd0, irq_status};
      12'h014: value = {28'd0, irq_enable};
      12'h018: value = {24'd0, err_flags};
      12'h01C: value = {16'd0, job_seq};
      12'h020, 12'h024: value = '0;
      12'h028: value = cnt_rd_err;
      12'h02C: value = cnt_wr_err;
      12'h030: value = cnt_refused;
      12'h034: value = cnt_frames;
      12'h040: value = done_count != 0 ? {1'b1, 9'd0, done_fifo[done_head]} : '0;
      12'h048: value = {o_eye_seq[0], o_eye_rows[0]};
      12'h04C: value = {o_eye_seq[1], o_eye_rows[1]};
      12'h050: value = {isp_started[0], isp_rows[0], isp_frame[0]};
      12'h054: value = {isp_started[1], isp_rows[1], isp_frame[1]};
      default: begin
        if (addr >= 12'h100 && addr < 12'h300 && addr[1:0] == 2'b00) value = stage[addr[11:2]];
        else mapped = 1'b0;
      end
    endcase
    return {mapped, value};
  endfunction

  // ==========================================================================
  // Copy engine
  // ==========================================================================
  logic [15:0] row, width, height;
  logic [2:0] task_index;
  logic [7:0] chunk;
  logic [3:0] beats, beat;
  logic [255:0] buffer[8];
  logic burst_error, frame_rd_err, frame_wr_err;
  logic [ 4:0] read_id;
  logic [ 7:0] feed;
  logic [15:0] frame_seq;
  logic [31:0] frame_isp;
  logic        extra_done;

  logic [3:0] src_plane, dst_plane;
  logic task_ref, task_chroma, has_dst;
  logic [15:0] task_row, need_rows;
  logic [39:0] src_addr, dst_addr;

  always_comb begin
    unique case (task_index)
      3'd0: begin
        src_plane = 4'd0;
        dst_plane = 4'd6;
      end
      3'd1: begin
        src_plane = 4'd3;
        dst_plane = 4'd8;
      end
      3'd2: begin
        src_plane = 4'd2;
        dst_plane = 4'd15;
      end
      3'd3: begin
        src_plane = 4'd5;
        dst_plane = 4'd15;
      end
      3'd4: begin
        src_plane = 4'd1;
        dst_plane = 4'd7;
      end
      default: begin
        src_plane = 4'd4;
        dst_plane = 4'd9;
      end
    endcase
    task_ref = task_index[0];
    task_chroma = task_index >= 3'd4;
    has_dst = dst_plane != 4'd15;
    task_row = task_chroma ? row >> 1 : row;
    need_rows = task_chroma ? row + 16'd1 : row;
    src_addr    = q_addr[q_head][src_plane] + 40'(q_stride[q_head][src_plane]) * 40'(task_row) + 40'(chunk) * 40'd256;
    dst_addr    = has_dst ? q_addr[q_head][dst_plane] + 40'(q_stride[q_head][dst_plane]) * 40'(task_row) + 40'(chunk) * 40'd256 : '0;
  end

  logic        row_ok;
  logic [15:0] isp_lag;
  always_comb begin
    isp_lag = isp_frame[task_ref] - (task_ref ? frame_isp[31:16] : frame_isp[15:0]);
    row_ok  = isp_started[task_ref] && ((!isp_lag[15] && isp_lag != 0) || (isp_lag == 0 && 16'(isp_rows[task_ref]) > need_rows));
    if (fault == 2) row_ok = 1'b1;
  end

  // forward evaluators 0 and 3 see the depth rows of references 0 and 1
  logic [3:0] proj_row_valid, proj_valid;
  logic  [X_BITS-1:0] proj_x;
  code_t              proj_code;
  map_t               identity_map;

  always_comb begin
    identity_map = '0;
    identity_map.h0[0] = map_entry_t'(64'sd1 <<< MAP_XY_FRAC);
    identity_map.h0[4] = map_entry_t'(64'sd1 <<< MAP_XY_FRAC);
    identity_map.h0[8] = map_entry_t'(64'sd1 <<< MAP_W_FRAC);
    if (fault == 8) identity_map.h1[2] = map_entry_t'(1);
    if (fault == 9) identity_map.h0[0] = identity_map.h0[0] + map_entry_t'(1);
    proj_x    = X_BITS'(chunk * 128 + 16'(feed));
    proj_code = code_t'(buffer[feed[6:4]][feed[3:0]*16 +: 16]);
  end

  for (genvar g = 0; g < 4; g++) begin : g_proj
    fdb_proj #(
        .TAG_BITS(1),
        .INDEX   (g)
    ) u_proj (
        .i_clk      (i_clk),
        .i_rst_n    (i_rst_n),
        .i_map      (identity_map),
        .i_row_valid(proj_row_valid[g]),
        .i_row_y    (Y_BITS'(row)),
        .i_valid    (proj_valid[g]),
        .i_x        (proj_x),
        .i_code     (proj_code),
        .i_tag      (1'b0),
        .o_valid    (),
        .o_ok       (),
        .o_u        (),
        .o_v        (),
        .o_w        (),
        .o_code     (),
        .o_x        (),
        .o_y        (),
        .o_tag      ()
    );
  end

  always_comb begin
    proj_row_valid = '0;
    proj_valid     = '0;
    if (state == S_FEED && (task_index == 3'd2 || task_index == 3'd3)) begin
      if (chunk == 0 && feed == 0) proj_row_valid[task_ref?3 : 0] = 1'b1;
      proj_valid[task_ref?3 : 0] = 1'b1;
    end
  end

  assign o_rd_arvalid = i_rst_n && state == S_AR;
  assign o_rd_arid = read_id;
  assign o_rd_araddr = src_addr;
  assign o_rd_arlen = 8'(beats - 1);
  assign o_rd_arsize = fault == 7 ? 3'd4 : 3'd5;
  assign o_rd_arburst = 2'b01;
  assign o_rd_rready = i_rst_n && state == S_R;

  assign o_wr_awvalid = i_rst_n && state == S_AW;
  assign o_wr_awid = 1'b0;
  assign o_wr_awaddr = (fault == 3 && row == 3 && chunk == 0) ? dst_addr + 40'h10_0000 : dst_addr;
  assign o_wr_awlen = 8'(beats - 1);
  assign o_wr_awsize = 3'd5;
  assign o_wr_awburst = 2'b01;
  assign o_wr_wvalid = i_rst_n && state == S_W;
  assign o_wr_wdata   = (burst_error && fault != 6) ? '0 :
                        (fault == 1 && row == 2 && chunk == 0 && beat == 0 && task_index == 0) ? buffer[beat[2:0]] ^ 256'd1 :
                        buffer[beat[2:0]];
  assign o_wr_wstrb = '1;
  assign o_wr_wlast = fault == 4 ? beat == beats - 2 : beat == beats - 1;

  // Fault 14 raises BREADY in the first reset cycle only, which the fault runs
  // start from zeroed state.
  logic reset_seen_r;
  always_ff @(posedge i_clk) if (!i_rst_n) reset_seen_r <= 1'b1;
  assign o_wr_bready = i_rst_n ? state == S_B : fault == 14 && !reset_seen_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      bvalid_r     <= 1'b0;
      rvalid_r     <= 1'b0;
      rdata_r      <= '0;
      rresp_r      <= '0;
      irq_status   <= '0;
      irq_enable   <= '0;
      err_flags    <= '0;
      job_seq      <= '0;
      cnt_rd_err   <= '0;
      cnt_wr_err   <= '0;
      cnt_frames   <= '0;
      cnt_refused  <= '0;
      isp_started  <= '0;
      isp_frame    <= '0;
      isp_rows     <= '0;
      q_count      <= '0;
      q_head       <= '0;
      done_count   <= '0;
      done_head    <= '0;
      busy         <= 1'b0;
      state        <= S_IDLE;
      o_eye_rows   <= '0;
      o_eye_seq    <= {16'hFFFF, 16'hFFFF};
      o_frame_done <= 1'b0;
      read_id      <= '0;
      extra_done   <= 1'b0;
      for (int i = 64; i < 192; i++) stage[i] <= '0;
    end else begin
      o_frame_done <= 1'b0;
      q_count      <= q_count + 3'(push_accept) - 3'(job_pop);
      done_count   <= done_count + 3'(done_push) - 3'(done_pop);

      // ISP counters
      for (int r = 0; r < 2; r++) begin
        if (i_isp_frame_start[r]) begin
          if (isp_started[r]) isp_frame[r] <= isp_frame[r] + 16'd1;
          isp_started[r] <= 1'b1;
          isp_rows[r]    <= '0;
        end else if (i_isp_row_done[r] && isp_started[r]) begin
          isp_rows[r] <= isp_rows[r] + 15'd1;
        end
      end

      // register writes
      if (bvalid_r && i_csr_bready) bvalid_r <= 1'b0;
      if (o_csr_awready) begin
        bvalid_r <= 1'b1;
        case (i_csr_awaddr)
          12'h008: begin
            if (i_csr_wdata[0]) begin
              if (q_count == 4) begin
                err_flags[2] <= 1'b1;
                cnt_refused  <= cnt_refused + 1;
              end else begin
                automatic logic [1:0] tail = q_head + 2'(q_count);
                q_size[tail] <= stage[12'h208>>2];
                q_isp[tail]  <= stage[12'h218>>2];
                q_seq[tail]  <= job_seq;
                for (int p = 0; p < 10; p++) begin
                  q_addr[tail][p] <= {
                    stage[(12'h224+12'(16*p))>>2][7:0], stage[(12'h220+12'(16*p))>>2]
                  };
                  q_stride[tail][p] <= stage[(12'h228+12'(16*p))>>2];
                end
                job_seq <= job_seq + 16'd1;
              end
            end
            if (done_pop) done_head <= done_head + 2'd1;
          end
          12'h010: irq_status <= irq_status & ~i_csr_wdata[3:0];
          12'h014: irq_enable <= i_csr_wdata[3:0];
          12'h018: err_flags <= err_flags & ~i_csr_wdata[7:0];
          default:
          if (i_csr_awaddr >= 12'h100 && i_csr_awaddr < 12'h300)
            stage[i_csr_awaddr[11:2]] <= i_csr_wdata;
        endcase
      end

      // register reads
      if (rvalid_r && i_csr_rready) rvalid_r <= 1'b0;
      if (o_csr_arready && i_csr_arvalid) begin
        automatic logic [32:0] result = read_reg(i_csr_araddr);
        rvalid_r <= 1'b1;
        rdata_r  <= result[32] ? result[31:0] : '0;
        rresp_r  <= result[32] ? 2'b00 : 2'b10;
      end

      // copy engine
      unique case (state)
        S_IDLE: begin
          if (fault == 11 && cnt_frames == 3 && !extra_done) begin
            o_frame_done <= 1'b1;
            extra_done   <= 1'b1;
          end
          if (q_count != 0 && !(o_csr_awready && i_csr_wdata[0] && i_csr_awaddr == 12'h008)) begin
            busy         <= 1'b1;
            width        <= q_size[q_head][15:0];
            height       <= q_size[q_head][31:16];
            frame_seq    <= q_seq[q_head];
            frame_isp    <= q_isp[q_head];
            frame_rd_err <= 1'b0;
            frame_wr_err <= 1'b0;
            row          <= '0;
            task_index   <= '0;
            chunk        <= '0;
            state        <= S_READY;
          end
        end
        S_READY: begin
          beats <= (32'(width) * 2 - 32'(chunk) * 256 >= 256) ? 4'd8 : 4'd4;
          if (row_ok) state <= S_AR;
        end
        S_AR:
        if (i_rd_arready) begin
          beat        <= '0;
          burst_error <= 1'b0;
          state       <= S_R;
        end
        S_R:
        if (i_rd_rvalid) begin
          buffer[beat[2:0]] <= i_rd_rdata;
          if (i_rd_rresp != 2'b00) burst_error <= 1'b1;
          beat <= beat + 4'd1;
          if (i_rd_rlast) begin
            read_id <= read_id + 5'd1;
            beat    <= '0;
            feed    <= '0;
            state   <= has_dst ? S_AW : S_FEED;
          end
        end
        S_FEED: begin
          feed <= feed + 8'd1;
          if (feed == 8'(beats * 16 - 1)) state <= S_NEXT;
        end
        S_AW:    if (i_wr_awready) state <= S_W;
        S_W:
        if (i_wr_wready) begin
          beat <= beat + 4'd1;
          if (beat == beats - 1) state <= S_B;
        end
        S_B:
        if (i_wr_bvalid) begin
          if (i_wr_bresp != 2'b00) begin
            frame_wr_err <= 1'b1;
            err_flags[1] <= 1'b1;
            cnt_wr_err   <= cnt_wr_err + 1;
          end
          state <= S_NEXT;
        end
        S_NEXT: begin
          if (burst_error) begin
            frame_rd_err <= 1'b1;
            err_flags[0] <= 1'b1;
            cnt_rd_err   <= cnt_rd_err + (fault == 12 ? 0 : 1);
            burst_error  <= 1'b0;
          end
          state <= S_READY;
          if (32'(chunk + 1) * 256 < 32'(width) * 2) begin
            chunk <= chunk + 8'd1;
          end else begin
            chunk <= '0;
            if (task_index < (row[0] ? 3'd3 : 3'd5)) begin
              task_index <= task_index + 3'd1;
            end else begin
              task_index    <= '0;
              o_eye_rows[0] <= row + 16'd1;
              o_eye_rows[1] <= row + 16'd1;
              o_eye_seq[0]  <= frame_seq;
              o_eye_seq[1]  <= frame_seq;
              row           <= row + 16'd1;
              if (row + 16'd1 == height) state <= S_DONE;
            end
          end
        end
        S_DONE: begin
          o_frame_done <= 1'b1;
          cnt_frames <= cnt_frames + 1;
          irq_status[0] <= 1'b1;
          if (err_flags != 0 || frame_rd_err || frame_wr_err) irq_status[2] <= 1'b1;
          if (done_push)
            done_fifo[done_head+2'(done_count)] <= {
              4'd0, frame_wr_err, frame_rd_err && fault != 10, frame_seq
            };
          q_head <= q_head + 2'd1;
          busy   <= 1'b0;
          state  <= (fault == 13) ? S_HANG : S_IDLE;
        end
        S_HANG:  state <= S_HANG;
        default: state <= S_IDLE;
      endcase
    end
  end

endmodule
