// ============================================================================
// fdb_xfm_ring.sv : strip ring stand-in for the generator testbench
// ============================================================================

// Behavioural model of the strip ring, used by the unit test until the real
// ring is built in rtl/xfm. It follows the port contract and releases slots
// by the same rule, but makes no attempt at timing or area.
module fdb_xfm_ring
  import fdb_pkg::*;
  import fdb_xfm_pkg::*;
(
    input  logic                                 i_clk,
    input  logic                                 i_rst_n,
    input  logic                                 i_take,
    input  job_t                                 i_take_job,
    output logic         [STRIP_RUN_BITS-1:0]    o_take_base,
    output logic                                 o_next_valid,
    output logic                                 o_next_bank,
    output logic                                 o_next_first,
    output logic                                 o_next_last,
    output pose_t        [               1:0]    o_next_pose,
    output logic         [               1:0]    o_next_use_job,
    input  logic                                 i_form_start,
    input  logic                                 i_form_done,
    input  logic                                 i_wr_en,
    input  logic                                 i_wr_ref,
    input  logic                                 i_wr_eye,
    input  strip_field_e                         i_wr_field,
    input  logic         [               3:0]    i_wr_entry,
    input  map_entry_t                           i_wr_data,
    input  logic                                 i_pub_fwd,
    input  logic                                 i_pub_rev,
    input  logic                                 i_pose_valid,
    input  logic                                 i_pose_ref,
    input  logic                                 i_pose_beat,
    input  logic                                 i_pose_err,
    input  logic         [  AXI_DATA_BITS-1:0]   i_pose_data,
    output logic         [               1:0]    o_pose_free,
    output strip_t       [               1:0][STRIP_SLOTS-1:0] o_strip,
    input  logic         [               3:0][   ROW_BITS-1:0] i_fwd_rows,
    input  logic         [               3:0][   ROW_BITS-1:0] i_rev_need,
    output logic                                 o_busy
);

  localparam int WORDS = POSE_ENTRY_BYTES / 4;

  typedef struct packed {
    logic [WORDS-1:0][31:0] words;
    logic                   failed;
  } entry_t;

  typedef struct {
    job_t                      job;
    logic [ROW_BITS-1:0]       row_base;
  } frame_t;

  // ==========================================================================
  // State
  // ==========================================================================
  frame_t                    frames      [$];
  entry_t                    buffer      [2][$];
  entry_t                    partial     [2];
  logic [STRIP_RUN_BITS-1:0] take_run;
  logic [ROW_BITS-1:0]       take_row;
  logic [STRIP_RUN_BITS-1:0] next_run;
  int                        next_index;
  logic                      forming;
  logic [STRIP_SLOTS-1:0]    in_use;
  logic [ROW_BITS-1:0]       last_row    [STRIP_SLOTS];
  strip_t [1:0][STRIP_SLOTS-1:0] slots;

  // The entry's words 12 to 15 are reserved
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic pose_t entry_pose(input entry_t entry);
    pose_t pose;
    for (int k = 0; k < 9; k++) begin
      pose.rot[k] = entry.words[k];
    end
    for (int k = 0; k < 3; k++) begin
      pose.trans[k] = entry.words[9+k];
    end
    return pose;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  function automatic logic passed(input logic [ROW_BITS-1:0] count,
                                  input logic [ROW_BITS-1:0] row);
    logic [ROW_BITS-1:0] ahead;
    ahead = count - row;
    return !ahead[ROW_BITS-1];
  endfunction

  // ==========================================================================
  // Next strip
  // ==========================================================================
  logic [STRIP_SLOT_BITS-1:0] next_slot;
  logic                       entries_ready;

  always_comb begin
    next_slot      = next_run[STRIP_SLOT_BITS-1:0];
    entries_ready  = 1'b1;
    o_next_valid   = 1'b0;
    o_next_bank    = 1'b0;
    o_next_first   = 1'b0;
    o_next_last    = 1'b0;
    o_next_pose    = '0;
    o_next_use_job = 2'b11;
    if (frames.size() != 0) begin
      o_next_bank  = frames[0].job.seq[0];
      o_next_first = (next_index == 0);
      o_next_last  = (next_index == int'(frames[0].job.strips) - 1);
      if (frames[0].job.strip_en) begin
        for (int r = 0; r < 2; r++) begin
          if (buffer[r].size() == 0) begin
            entries_ready = 1'b0;
          end else begin
            o_next_pose[r]    = entry_pose(buffer[r][0]);
            o_next_use_job[r] = buffer[r][0].failed;
          end
        end
      end
      o_next_valid = entries_ready && (forming || !in_use[next_slot]);
    end
  end

  // ==========================================================================
  // Frames, entries, slots and releases
  // ==========================================================================
  logic [ROW_BITS-1:0] first_row;
  logic [ROW_BITS-1:0] final_row;

  always_comb begin
    first_row = '0;
    final_row = '0;
    if (frames.size() != 0) begin
      first_row = frames[0].row_base + ROW_BITS'(next_index << frames[0].job.strip_log2);
      if (next_index == int'(frames[0].job.strips) - 1) begin
        final_row = frames[0].row_base + ROW_BITS'(frames[0].job.height) - 1'b1;
      end else begin
        final_row = first_row + ROW_BITS'((1 << frames[0].job.strip_log2) - 1);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    o_pose_free <= '0;
    if (!i_rst_n) begin
      frames.delete();
      buffer[0].delete();
      buffer[1].delete();
      partial    <= '{default: '0};
      take_run   <= '0;
      take_row   <= '0;
      next_run   <= '0;
      next_index <= 0;
      forming    <= 1'b0;
      in_use     <= '0;
      for (int r = 0; r < 2; r++) begin
        for (int slot = 0; slot < STRIP_SLOTS; slot++) begin
          slots[r][slot].fwd_valid <= 1'b0;
          slots[r][slot].rev_valid <= 1'b0;
          slots[r][slot].run       <= '0;
        end
      end
    end else begin
      // releases
      for (int s = 0; s < STRIP_SLOTS; s++) begin
        if (in_use[s] && !(forming && (STRIP_SLOT_BITS'(s) == next_slot))) begin
          logic done;
          done = 1'b1;
          for (int r = 0; r < 2; r++) begin
            for (int e = 0; e < 2; e++) begin
              done &= passed(i_fwd_rows[2*r+e], last_row[s] + 1'b1);
              done &= passed(i_rev_need[2*e+r], last_row[s] + 1'b1);
            end
          end
          if (done) begin
            in_use[s]              <= 1'b0;
            slots[0][s].fwd_valid <= 1'b0;
            slots[0][s].rev_valid <= 1'b0;
            slots[1][s].fwd_valid <= 1'b0;
            slots[1][s].rev_valid <= 1'b0;
          end
        end
      end

      // pose beats
      if (i_pose_valid) begin
        if (!i_pose_beat) begin
          partial[i_pose_ref].words[7:0] <= i_pose_data;
          partial[i_pose_ref].failed     <= i_pose_err;
        end else begin
          entry_t entry;
          entry             = partial[i_pose_ref];
          entry.words[15:8] = i_pose_data;
          entry.failed      = partial[i_pose_ref].failed || i_pose_err;
          buffer[i_pose_ref].push_back(entry);
        end
      end

      // frames
      if (i_take) begin
        frames.push_back('{job: i_take_job, row_base: take_row});
        take_run <= take_run + STRIP_RUN_BITS'(i_take_job.strips);
        take_row <= take_row + ROW_BITS'(i_take_job.height);
      end

      // strip being formed
      if (i_form_start) begin
        forming           <= 1'b1;
        in_use[next_slot] <= 1'b1;
        last_row[next_slot] <= final_row;
        for (int r = 0; r < 2; r++) begin
          slots[r][next_slot].run       <= next_run;
          slots[r][next_slot].fwd_valid <= 1'b0;
          slots[r][next_slot].rev_valid <= 1'b0;
        end
      end
      if (i_wr_en) begin
        case (i_wr_field)
          FIELD_FWD_H0: slots[i_wr_ref][next_slot].fwd[i_wr_eye].h0[i_wr_entry] <= i_wr_data;
          FIELD_FWD_H1: slots[i_wr_ref][next_slot].fwd[i_wr_eye].h1[i_wr_entry] <= i_wr_data;
          FIELD_REV_H0: slots[i_wr_ref][next_slot].rev[i_wr_eye].h0[i_wr_entry] <= i_wr_data;
          FIELD_REV_H1: slots[i_wr_ref][next_slot].rev[i_wr_eye].h1[i_wr_entry] <= i_wr_data;
          FIELD_QC0:    slots[i_wr_ref][next_slot].qc[i_wr_eye].c0 <= i_wr_data;
          default:      slots[i_wr_ref][next_slot].qc[i_wr_eye].c1 <= i_wr_data;
        endcase
      end
      if (i_pub_fwd) begin
        slots[0][next_slot].fwd_valid <= 1'b1;
        slots[1][next_slot].fwd_valid <= 1'b1;
      end
      if (i_pub_rev) begin
        slots[0][next_slot].rev_valid <= 1'b1;
        slots[1][next_slot].rev_valid <= 1'b1;
      end
      if (i_form_done) begin
        forming  <= 1'b0;
        next_run <= next_run + 1'b1;
        if (frames[0].job.strip_en) begin
          void'(buffer[0].pop_front());
          void'(buffer[1].pop_front());
          o_pose_free <= 2'b11;
        end
        if (next_index == int'(frames[0].job.strips) - 1) begin
          void'(frames.pop_front());
          next_index <= 0;
        end else begin
          next_index <= next_index + 1;
        end
      end
    end
  end

  assign o_take_base = take_run;
  assign o_strip     = slots;
  assign o_busy      = (frames.size() != 0) || (buffer[0].size() != 0) || (buffer[1].size() != 0);

  // ==========================================================================
  // Assertions
  // ==========================================================================
  a_buffer_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (buffer[0].size() <= POSE_BUF_ENTRIES) && (buffer[1].size() <= POSE_BUF_ENTRIES))
  else $error("pose buffer overflow");

  a_two_frames :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) frames.size() <= 2)
  else $error("more than two frames taken and not formed");

  a_write_forming :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (i_wr_en || i_pub_fwd || i_pub_rev || i_form_done) |-> forming)
  else $error("slot written while no strip is being formed");

endmodule
