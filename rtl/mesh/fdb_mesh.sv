// ============================================================================
// fdb_mesh.sv : mesh unit, row ranges and cell seeds
// ============================================================================

module fdb_mesh
  import fdb_pkg::*;
  import fdb_mesh_pkg::*;
#(
    parameter int EYE = 0
) (
    input logic i_clk,
    input logic i_rst_n,

    input bank_t [1:0] i_bank,

    input  logic                     i_knot_valid,
    input  logic [AXI_DATA_BITS-1:0] i_knot_data,
    output logic [KNOT_ROW_BITS-1:0] o_knot_free,

    output logic   [1:0] o_seed_valid,
    input  logic   [1:0] i_seed_ready,
    output mitem_t [1:0] o_seed,

    output logic o_mesh_flag,
    output logic o_mesh_flag_bank,
    output logic o_pace,
    output logic o_pace_bank,
    output logic o_busy
);

  localparam int PASS_BITS = Y_BITS + 1;

  typedef enum logic [2:0] {
    ST_IDLE,
    ST_SETUP,
    ST_WAIT,
    ST_PASS,
    ST_DRAIN,
    ST_END
  } state_e;

  state_e                     state_r;
  logic   [     SEQ_BITS-1:0] frame_r;
  logic                       mesh_en_r;
  logic   [     DIM_BITS-1:0] width_r;
  logic   [     DIM_BITS-1:0] height_r;
  logic   [     DIM_BITS-1:0] out_width_r;
  logic   [     DIM_BITS-1:0] out_height_r;
  logic   [     COL_BITS-1:0] last_col_r;
  logic   [    PASS_BITS-1:0] row_r;
  logic   [     COL_BITS-1:0] col_r;
  logic                       phase_r;
  logic                       cell_r;
  logic                       final_r;
  logic                       last_cell_r;
  rnd_t                       last_row_r;
  logic   [   KADDR_BITS-1:0] base_r;
  logic   [   KADDR_BITS-1:0] up_addr_r;
  logic   [   KADDR_BITS-1:0] low_addr_r;
  logic   [KNOT_ROW_BITS-1:0] knot_free_r;
  logic   [   AVAIL_BITS-1:0] avail_r;
  logic   [ MCREDIT_BITS-1:0] credit_r         [2];

  // ==========================================================================
  // Frame start
  // ==========================================================================
  logic                       start;
  logic                       start_mesh;
  logic   [     DIM_BITS-1:0] start_width;
  logic   [     DIM_BITS-1:0] start_height;
  logic   [     DIM_BITS-1:0] start_out_width;
  logic   [     DIM_BITS-1:0] start_out_height;

  assign start_mesh = i_bank[frame_r[0]].job.mesh_en;
  assign start_width = i_bank[frame_r[0]].job.width;
  assign start_height = i_bank[frame_r[0]].job.height;
  assign start_out_width = i_bank[frame_r[0]].job.out_width;
  assign start_out_height = i_bank[frame_r[0]].job.out_height;
  assign start            = (state_r == ST_IDLE) && i_bank[frame_r[0]].valid
                            && (i_bank[frame_r[0]].job.seq == frame_r);

  // ==========================================================================
  // Knot rows
  // ==========================================================================
  logic                    load_wen;
  logic   [KADDR_BITS-1:0] load_waddr;
  kword_t                  load_wdata;
  logic                    row_done;

  fdb_mesh_load u_load (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_bank      (i_bank),
      .i_knot_valid(i_knot_valid),
      .i_knot_data (i_knot_data),
      .i_knot_free (knot_free_r),
      .o_wen       (load_wen),
      .o_waddr     (load_waddr),
      .o_wdata     (load_wdata),
      .o_row_done  (row_done)
  );

  logic                    knot_ren;
  logic   [KADDR_BITS-1:0] knot_raddr;
  kword_t                  knot_rdata;

  fdb_ram_1r1w #(
      .WIDTH($bits(kword_t)),
      .DEPTH(KNOT_DEPTH)
  ) u_knots (
      .i_clk  (i_clk),
      .i_wen  (load_wen),
      .i_waddr(load_waddr),
      .i_wdata(load_wdata),
      .i_ren  (i_rst_n && knot_ren),
      .i_raddr(knot_raddr),
      .o_rdata(knot_rdata)
  );

  // ==========================================================================
  // Pass control
  // ==========================================================================
  // Pass Y of a frame forms the column values of output row Y and its
  // header, and sends the seeds of row Y - 1 from the values it replaces.
  // Pass OUT_H sends only the seeds of the last row. A cell row start
  // spends two cycles on a column, one for each knot word.
  logic                 credit_ok;
  logic                 seed_op;
  logic                 op_valid;
  logic                 col_last;
  logic                 head;
  logic                 consume;
  logic                 pass_cell;
  logic                 pass_final;
  logic                 pass_ready;
  logic                 col_idle;
  logic                 check_idle;
  logic [          1:0] consumed;
  logic [KROW_BITS-1:0] krow;

  function automatic logic [KADDR_BITS-1:0] next_base(input logic [KADDR_BITS-1:0] base);
    return (int'(base) == (KNOT_SLOTS - 1) * KNOT_WORDS) ? '0 : base + KADDR_BITS'(KNOT_WORDS);
  endfunction

  assign credit_ok  = (credit_r[0] != '0) && (credit_r[1] != '0);
  assign seed_op    = (row_r != '0) && (col_r != '0);
  assign col_last   = (col_r == last_col_r);
  assign krow       = KROW_BITS'(row_r >> CELL_LOG2);
  assign pass_final = (row_r == PASS_BITS'(out_height_r));
  assign pass_cell  = (row_r[CELL_LOG2-1:0] == '0) && !pass_final;
  assign pass_ready = !(pass_cell && mesh_en_r) || (int'(avail_r) >= 2);

  always_comb begin
    op_valid   = 1'b0;
    knot_ren   = 1'b0;
    knot_raddr = up_addr_r;
    if (state_r == ST_PASS) begin
      if (cell_r && !phase_r) begin
        knot_ren = mesh_en_r && (credit_ok || !seed_op);
      end else if (cell_r) begin
        op_valid   = 1'b1;
        knot_ren   = mesh_en_r;
        knot_raddr = low_addr_r;
      end else begin
        op_valid = credit_ok || !seed_op;
      end
    end
  end

  assign head    = (state_r == ST_DRAIN) && col_idle && !final_r && credit_ok;
  assign consume = head && cell_r && mesh_en_r;
  assign consumed = !consume ? 2'd0 : (last_cell_r ? 2'd2 : 2'd1);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r      <= ST_IDLE;
      frame_r      <= '0;
      mesh_en_r    <= 1'b0;
      width_r      <= '0;
      height_r     <= '0;
      out_width_r  <= '0;
      out_height_r <= '0;
      last_col_r   <= '0;
      row_r        <= '0;
      col_r        <= '0;
      phase_r      <= 1'b0;
      cell_r       <= 1'b0;
      final_r      <= 1'b0;
      last_cell_r  <= 1'b0;
      last_row_r   <= '0;
      base_r       <= '0;
      up_addr_r    <= '0;
      low_addr_r   <= '0;
    end else begin
      case (state_r)
        ST_IDLE: begin
          if (start) begin
            state_r      <= ST_SETUP;
            mesh_en_r    <= start_mesh;
            width_r      <= start_width;
            height_r     <= start_height;
            out_width_r  <= start_out_width;
            out_height_r <= start_out_height;
          end
        end

        ST_SETUP: begin
          state_r    <= ST_WAIT;
          last_col_r <= COL_BITS'(out_width_r >> CELL_LOG2);
          last_row_r <= rnd_t'(height_r - 1'b1);
          row_r      <= '0;
        end

        ST_WAIT: begin
          if (pass_ready) begin
            state_r     <= ST_PASS;
            col_r       <= '0;
            phase_r     <= 1'b0;
            cell_r      <= pass_cell;
            final_r     <= pass_final;
            last_cell_r <= (DIM_BITS'(row_r) + DIM_BITS'(CELL)) >= out_height_r;
            up_addr_r   <= base_r;
            low_addr_r  <= next_base(base_r);
          end
        end

        ST_PASS: begin
          if (cell_r && !phase_r && (credit_ok || !seed_op)) begin
            phase_r <= 1'b1;
          end
          if (op_valid) begin
            phase_r <= 1'b0;
            col_r   <= col_r + 1'b1;
            if (col_r[LANE_BITS-1:0] == '1) begin
              up_addr_r  <= up_addr_r + 1'b1;
              low_addr_r <= low_addr_r + 1'b1;
            end
            if (col_last) begin
              state_r <= ST_DRAIN;
            end
          end
        end

        ST_DRAIN: begin
          if (col_idle && final_r) begin
            state_r <= ST_END;
          end
          if (head) begin
            state_r <= ST_WAIT;
            row_r   <= row_r + 1'b1;
          end
          if (consume) begin
            base_r <= last_cell_r ? next_base(next_base(base_r)) : next_base(base_r);
          end
        end

        ST_END: begin
          if (col_idle && check_idle) begin
            state_r <= ST_IDLE;
            frame_r <= frame_r + 1'b1;
          end
        end

        default: begin
          state_r <= ST_IDLE;
        end
      endcase
    end
  end

  // ==========================================================================
  // Knot buffer space
  // ==========================================================================
  // Both advanced counts are formed a cycle ahead, so the late consume only
  // selects one. This holds because a consume leaves the drain state.
  logic [KNOT_ROW_BITS-1:0] knot_free_one_r;
  logic [KNOT_ROW_BITS-1:0] knot_free_two_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      knot_free_r     <= KNOT_ROW_BITS'(KNOT_SLOTS);
      knot_free_one_r <= KNOT_ROW_BITS'(KNOT_SLOTS + 1);
      knot_free_two_r <= KNOT_ROW_BITS'(KNOT_SLOTS + 2);
      avail_r         <= '0;
    end else begin
      knot_free_one_r <= knot_free_r + KNOT_ROW_BITS'(1);
      knot_free_two_r <= knot_free_r + KNOT_ROW_BITS'(2);
      case (consumed)
        2'd1:    knot_free_r <= knot_free_one_r;
        2'd2:    knot_free_r <= knot_free_two_r;
        default: knot_free_r <= knot_free_r;
      endcase
      avail_r <= avail_r + AVAIL_BITS'(row_done) - AVAIL_BITS'(consumed);
    end
  end

  assign o_knot_free = knot_free_r;

  // ==========================================================================
  // Column values
  // ==========================================================================
  logic   item_valid;
  mitem_t item;

  fdb_mesh_col u_col (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_op_valid   (op_valid),
      .i_op_col     (col_r),
      .i_op_first   (col_r == '0),
      .i_op_seed    (seed_op),
      .i_op_write   (!final_r),
      .i_op_reload  (cell_r),
      .i_op_identity(!mesh_en_r),
      .i_op_krow    (krow),
      .i_knot_rdata (knot_rdata),
      .i_head       (head),
      .i_last_row   (last_row_r),
      .o_item_valid (item_valid),
      .o_item       (item),
      .o_idle       (col_idle)
  );

  // ==========================================================================
  // Flag and pace checks
  // ==========================================================================
  fdb_mesh_check u_check (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_setup         (state_r == ST_SETUP),
      .i_width         (width_r),
      .i_out_width     (out_width_r),
      .i_bank_sel      (frame_r[0]),
      .i_head          (item_valid && item.head),
      .i_range         (item.range),
      .o_mesh_flag     (o_mesh_flag),
      .o_mesh_flag_bank(o_mesh_flag_bank),
      .o_pace          (o_pace),
      .o_pace_bank     (o_pace_bank),
      .o_idle          (check_idle)
  );

  // ==========================================================================
  // Item FIFOs and credits
  // ==========================================================================
  // Items are reserved at issue, so a FIFO always has room for the items in
  // flight and the column pipeline never stalls.
  localparam int LEVEL_BITS = $clog2(MESH_FIFO_DEPTH + 1);

  logic                  reserve;
  logic [           1:0] fifo_ready;
  logic [           1:0] fifo_valid;
  logic [           1:0] pop;
  logic [LEVEL_BITS-1:0] level      [2];

  assign reserve = (op_valid && seed_op) || head;

  for (genvar ref_index = 0; ref_index < 2; ref_index++) begin : g_ref
    fdb_fifo #(
        .WIDTH($bits(mitem_t)),
        .DEPTH(MESH_FIFO_DEPTH)
    ) u_fifo (
        .i_clk  (i_clk),
        .i_rst_n(i_rst_n),
        .i_valid(item_valid),
        .o_ready(fifo_ready[ref_index]),
        .i_data (item),
        .o_valid(fifo_valid[ref_index]),
        .i_ready(i_seed_ready[ref_index] && i_rst_n),
        .o_data (o_seed[ref_index]),
        .o_level(level[ref_index])
    );

    assign o_seed_valid[ref_index] = fifo_valid[ref_index] && i_rst_n;
    assign pop[ref_index]          = o_seed_valid[ref_index] && i_seed_ready[ref_index];

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        credit_r[ref_index] <= MCREDIT_BITS'(MESH_FIFO_DEPTH);
      end else begin
        credit_r[ref_index] <= credit_r[ref_index] - MCREDIT_BITS'(reserve)
                               + MCREDIT_BITS'(pop[ref_index]);
      end
    end
  end

  assign o_busy = (state_r != ST_IDLE) || (|fifo_valid) || !col_idle || !check_idle;

  // ==========================================================================
  // Assertions
  // ==========================================================================
`ifndef SYNTHESIS
  logic [PASS_BITS-1:0] heads_r;
  logic [ COL_BITS-1:0] seeds_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      heads_r <= '0;
      seeds_r <= '0;
    end else if (state_r == ST_SETUP) begin
      heads_r <= '0;
      seeds_r <= '0;
    end else if (item_valid && item.head) begin
      heads_r <= heads_r + 1'b1;
      seeds_r <= '0;
    end else if (item_valid) begin
      seeds_r <= seeds_r + 1'b1;
    end
  end

  a_push_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) item_valid |-> (&fifo_ready))
  else $error("mesh %0d: item pushed into a full FIFO", EYE);
  a_out_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (o_seed_valid[0] && !i_seed_ready[0]) |=> (o_seed_valid[0] && $stable(
      o_seed[0]
  )))
  else $error("mesh %0d: ref 0 item withdrawn before the transfer", EYE);
  a_out_hold1 :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (o_seed_valid[1] && !i_seed_ready[1]) |=> (o_seed_valid[1] && $stable(
      o_seed[1]
  )))
  else $error("mesh %0d: ref 1 item withdrawn before the transfer", EYE);
  a_credit0 :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    int'(credit_r[0]) + int'(level[0]) <= MESH_FIFO_DEPTH)
  else $error("mesh %0d: ref 0 credits out of range", EYE);
  a_credit1 :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    int'(credit_r[1]) + int'(level[1]) <= MESH_FIFO_DEPTH)
  else $error("mesh %0d: ref 1 credits out of range", EYE);
  a_reserve_credit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) reserve |-> credit_ok)
  else $error("mesh %0d: item reserved without a credit", EYE);
  a_seed_after_head :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (item_valid && !item.head) |-> ((heads_r != '0) && (seeds_r < last_col_r)))
  else $error("mesh %0d: seed outside a row or past the row's last cell", EYE);
  a_head_after_row :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (item_valid && item.head && (heads_r != '0)) |-> (seeds_r == last_col_r))
  else $error("mesh %0d: row header before the previous row's last seed", EYE);
  a_rows_in_frame :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (item_valid && item.head) |-> (heads_r < PASS_BITS'(out_height_r)))
  else $error("mesh %0d: more row headers than output rows", EYE);
  a_frame_complete :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    ((state_r == ST_END) && col_idle && check_idle)
    |-> ((heads_r == PASS_BITS'(out_height_r)) && (seeds_r == last_col_r)))
  else
    $error("mesh %0d: frame ended with %0d rows and %0d seeds in the last", EYE, heads_r, seeds_r);
  a_avail_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) int'(avail_r) <= KNOT_SLOTS)
  else $error("mesh %0d: more knot rows held than the buffer has", EYE);
  a_avail_consume :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (avail_r >= AVAIL_BITS'(consumed)))
  else $error("mesh %0d: knot row released before it was loaded", EYE);
  a_consume_spaced :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) consume |=> !consume)
  else $error("mesh %0d: knot rows consumed in consecutive cycles", EYE);
  a_knots_loaded :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (knot_ren && (state_r == ST_PASS)) |-> (int'(avail_r) >= 2))
  else $error("mesh %0d: knot row read before it was loaded", EYE);
  a_no_knots_off :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (knot_ren |-> mesh_en_r))
  else $error("mesh %0d: knot buffer read in a frame without the mesh", EYE);
  a_frame_size :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    start |-> ((start_out_width >= DIM_BITS'(2 * CELL))
               && (start_out_width <= start_width)
               && (start_width <= DIM_BITS'(MAX_WIDTH))
               && (start_out_width[CELL_LOG2:0] == '0)
               && (start_out_height >= DIM_BITS'(2))
               && (start_out_height <= start_height)
               && !start_out_height[0]))
  else $error("mesh %0d: output size outside the supported range", EYE);
`endif

endmodule
