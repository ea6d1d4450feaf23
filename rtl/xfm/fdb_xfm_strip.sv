// ============================================================================
// fdb_xfm_strip.sv : transform generator strip bounds and slot writes
// ============================================================================

module fdb_xfm_strip
  import fdb_pkg::*;
  import fdb_xfm_pkg::*;
(
    input  logic                 i_clk,
    input  logic                 i_rst_n,

    // Items
    input  logic                 i_take,
    input  logic                 i_form_start,
    input  logic                 i_form_done,
    input  logic                 i_next_last,

    // Write back
    input  logic                 i_store,
    input  tgt_e                 i_class,
    input  logic [          1:0] i_index,
    input  logic [          3:0] i_entry,
    input  map_entry_t           i_value,
    input  logic                 i_pub_fwd,
    input  logic [          3:0] i_pub_rev,

    // Slot writes
    output logic                 o_wr_en,
    output logic                 o_wr_ref,
    output logic                 o_wr_eye,
    output strip_field_e         o_wr_field,
    output logic [          3:0] o_wr_entry,
    output map_entry_t           o_wr_data,

    // Strip state
    output logic                 o_started,
    output logic                 o_use_first,
    output logic [3:0][15:0]     o_bound,
    output logic                 o_pose_flag
);

  logic             started_r;
  logic             last_r;
  logic [1:0]       open_frames_r;
  logic [3:0][15:0] bound_r;
  logic             fwd_done_r;
  logic [3:0]       rev_done_r;

  // ==========================================================================
  // Bounds and pose flag
  // ==========================================================================
  always_comb begin
    o_pose_flag = 1'b0;
    for (int k = 0; k < 4; k++) begin
      if (int'(bound_r[k]) > BAND) begin
        o_pose_flag = 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      bound_r    <= '0;
      fwd_done_r <= 1'b0;
      rev_done_r <= '0;
    end else begin
      if (i_form_start) begin
        bound_r    <= '0;
        fwd_done_r <= 1'b0;
        rev_done_r <= '0;
      end
      if (i_store && (i_class == TGT_MISC) && (int'(i_entry) == MISC_BOUND)) begin
        bound_r[i_index] <= 16'(clamp(i_value, BOUND_MAX));
      end
      if (i_pub_fwd) begin
        fwd_done_r <= 1'b1;
      end
      if (i_pub_rev != '0) begin
        rev_done_r <= rev_done_r | i_pub_rev;
      end
    end
  end

  // ==========================================================================
  // Strips in progress
  // ==========================================================================
  // open_frames_r counts the taken frames whose last strip is not formed.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      started_r     <= 1'b0;
      last_r        <= 1'b0;
      open_frames_r <= '0;
    end else begin
      if (i_form_start) begin
        started_r <= 1'b1;
        last_r    <= i_next_last;
      end
      if (i_form_done) begin
        started_r <= 1'b0;
      end
      if (i_take) begin
        open_frames_r <= open_frames_r + 1'b1;
      end else if (i_form_done && last_r) begin
        open_frames_r <= open_frames_r - 1'b1;
      end
    end
  end

  // ==========================================================================
  // Slot writes
  // ==========================================================================
  // Forward maps are indexed 2*ref + eye, reverse maps and qc 2*eye + ref.
  logic forward_store;

  assign forward_store = (i_class == TGT_FWD_H0) || (i_class == TGT_FWD_H1);
  assign o_wr_en       = i_store && (i_class inside {TGT_FWD_H0, TGT_FWD_H1, TGT_REV_H0,
      TGT_REV_H1, TGT_QC});
  assign o_wr_ref      = forward_store ? i_index[1] : i_index[0];
  assign o_wr_eye      = forward_store ? i_index[0] : i_index[1];
  assign o_wr_entry    = (i_class == TGT_QC) ? '0 : i_entry;
  assign o_wr_data     = i_value;

  always_comb begin
    case (i_class)
      TGT_FWD_H0: o_wr_field = FIELD_FWD_H0;
      TGT_FWD_H1: o_wr_field = FIELD_FWD_H1;
      TGT_REV_H0: o_wr_field = FIELD_REV_H0;
      TGT_REV_H1: o_wr_field = FIELD_REV_H1;
      default:    o_wr_field = i_entry[0] ? FIELD_QC1 : FIELD_QC0;
    endcase
  end

  assign o_started   = started_r;
  assign o_use_first = (open_frames_r == '0);
  assign o_bound     = bound_r;

  // ==========================================================================
  // Assertions
  // ==========================================================================
`ifndef SYNTHESIS
  a_publish_forward_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_pub_fwd |-> !fwd_done_r)
  else $error("forward maps of a strip published twice");

  a_publish_reverse_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (i_pub_rev != '0) |-> ($onehot(i_pub_rev) && fwd_done_r && ((i_pub_rev & rev_done_r) == '0)))
  else $error("reverse map of a strip published twice or before its forward maps");

  a_forward_stored_before_publish :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (o_wr_en && forward_store) |-> !fwd_done_r)
  else $error("forward map stored after it was published");

  a_reverse_stored_before_publish :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (o_wr_en && !forward_store) |-> !rev_done_r[i_index])
  else $error("reverse map or qc stored after it was published");

  // Store counts at publish
  localparam int FWD_STORES     = 4 * (9 + 3);  // four maps, base entries and kept increments
  localparam int REV_MAP_STORES = 9 + 6 + 2;    // base entries, kept increments, c0 and c1

  logic [5:0]      fwd_stores_r;
  logic [3:0][4:0] rev_stores_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_form_start) begin
      fwd_stores_r <= '0;
      rev_stores_r <= '0;
    end else if (o_wr_en && forward_store) begin
      fwd_stores_r <= fwd_stores_r + 1'b1;
    end else if (o_wr_en) begin
      rev_stores_r[i_index] <= rev_stores_r[i_index] + 1'b1;
    end
  end

  a_forward_whole :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_pub_fwd |-> (int'(fwd_stores_r) == FWD_STORES))
  else $error("forward maps published before all their entries were stored");

  for (genvar k = 0; k < 4; k++) begin : g_reverse_whole
    a_reverse_whole :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_pub_rev[k] |-> (int'(rev_stores_r[k]) == REV_MAP_STORES))
    else $error("reverse map %0d published before its entries and qc were stored", k);
  end

  a_slot_store_started :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_wr_en |-> started_r)
  else $error("slot written before its strip started");

  a_form_done_published :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_form_done |-> (started_r && fwd_done_r && (rev_done_r == '1)))
  else $error("strip finished without publishing its maps");

  a_start_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_form_start |-> !started_r)
  else $error("strip started while another is being formed");

  a_open_frames :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (open_frames_r <= 2'd2) && !(i_form_done && last_r && (open_frames_r == '0)))
  else $error("more than two frames with strips left, or a frame finished twice");
`endif

endmodule
