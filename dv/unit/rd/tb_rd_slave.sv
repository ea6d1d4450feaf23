// ============================================================================
// tb_rd_slave.sv : AXI4 read slave model with reordering
// ============================================================================

module tb_rd_slave
  import fdb_pkg::*;
  import tb_rd_pkg::*;
(
    input  logic                       i_clk,
    input  logic                       i_rst_n,
    input  int                         i_lat_min,
    input  int                         i_lat_max,
    input  int                         i_arready_pct,
    input  int                         i_gap_pct,
    input  int                         i_err_pct,
    input  int                         i_err_knot_pct,
    input  int                         i_err_pose_pct,
    input  order_e                     i_order,
    input  bit                         i_err_multi,
    input  int                         i_hold_per_mille,
    input  int                         i_hold_max,
    input  longint                     i_slow_addr,
    input  int                         i_slow_latency,
    input  logic                       i_arvalid,
    output logic                       o_arready,
    input  logic   [   RD_ID_BITS-1:0] i_arid,
    input  logic   [AXI_ADDR_BITS-1:0] i_araddr,
    input  logic   [ AXI_LEN_BITS-1:0] i_arlen,
    output logic                       o_rvalid,
    input  logic                       i_rready,
    output logic   [   RD_ID_BITS-1:0] o_rid,
    output logic   [AXI_DATA_BITS-1:0] o_rdata,
    output logic   [              1:0] o_rresp,
    output logic                       o_rlast,
    output int                         o_outstanding,
    output int                         o_fails
);

  localparam int IDS = 2 ** RD_ID_BITS;
  localparam int QUIET_CYCLES = 64;
  localparam logic [1:0] RESP_EXOKAY = 2'b01;
  localparam logic [1:0] RESP_DECERR = 2'b11;

  bit     busy           [IDS];
  longint addr           [IDS];
  int     last           [IDS];
  int     beat           [IDS];
  bit     err_beat       [IDS] [BURST_BEATS];
  longint due            [IDS];
  longint order          [IDS];
  longint now;
  longint accepted;
  longint last_ar;
  int     current;
  int     locked;
  int     previous;
  longint previous_order;
  int     ar_hold;
  int     r_hold;
  bit     draining;
  int     drained;
  int     ar_stall;
  int     r_gap;

  function automatic int pick(int lo, int hi);
    return lo + int'($urandom % 32'(hi - lo + 1));
  endfunction

  function automatic logic [1:0] error_response();
    int draw;
    draw = pick(0, 9);
    if (!i_err_multi) begin
      return (draw < 5) ? AXI_RESP_SLVERR : RESP_DECERR;
    end
    return (draw == 0) ? RESP_EXOKAY : (draw == 1) ? RESP_DECERR : AXI_RESP_SLVERR;
  endfunction

  // An earlier burst of another ID still waiting for beats
  function automatic bit older_busy(int id, bit full_only);
    for (int s = 0; s < IDS; s++) begin
      if (s != id && busy[s] && order[s] < order[id] &&
          (!full_only || last[s] == BURST_BEATS - 1)) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  function automatic bit any_due();
    for (int s = 0; s < IDS; s++) begin
      if (busy[s] && due[s] <= now) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  function automatic int open_burst(bit newest);
    int chosen;
    chosen = -1;
    for (int s = 0; s < IDS; s++) begin
      if (busy[s] && (chosen < 0 || (order[s] > order[chosen]) == newest)) begin
        chosen = s;
      end
    end
    return chosen;
  endfunction

  // Picks the ID of the next beat under the session's order, or returns -1
  function automatic int choose();
    int ready_ids[$];
    int short_ids[$];
    int chosen;
    if (locked >= 0 && busy[locked] && due[locked] <= now) begin
      return locked;
    end
    chosen = -1;
    for (int s = 0; s < IDS; s++) begin
      if (busy[s] && due[s] <= now) begin
        ready_ids.push_back(s);
        if (last[s] < BURST_BEATS - 1) begin
          short_ids.push_back(s);
        end
      end
    end
    case (i_order)
      ORDER_IN: begin
        chosen = open_burst(1'b0);
      end
      ORDER_REVERSE: begin
        chosen = draining ? open_burst(1'b1) : -1;
      end
      ORDER_SHORT: begin
        if (short_ids.size() != 0) begin
          chosen = short_ids[pick(0, short_ids.size()-1)];
        end else if (ready_ids.size() != 0) begin
          chosen = ready_ids[pick(0, ready_ids.size()-1)];
        end
      end
      default: begin
        if (ready_ids.size() != 0) begin
          chosen = ready_ids[pick(0, ready_ids.size()-1)];
        end
      end
    endcase
    return (chosen >= 0 && due[chosen] <= now) ? chosen : -1;
  endfunction

  always @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int s = 0; s < IDS; s++) begin
        busy[s] = 1'b0;
      end
      now           = 0;
      accepted      = 0;
      last_ar       = 0;
      current       = -1;
      locked        = -1;
      previous      = -1;
      ar_hold       = 0;
      r_hold        = 0;
      draining      = 1'b0;
      drained       = 0;
      ar_stall      = 0;
      r_gap         = 0;
      o_outstanding = 0;
      o_fails       = 0;
      o_arready <= 1'b0;
      o_rvalid  <= 1'b0;
      o_rlast   <= 1'b0;
    end else begin
      now++;

      // Longest stalls seen by the read engine
      ar_stall = (i_arvalid && !o_arready) ? ar_stall + 1 : 0;
      longest_ar_stall = (ar_stall > longest_ar_stall) ? ar_stall : longest_ar_stall;
      r_gap = (!o_rvalid && any_due()) ? r_gap + 1 : 0;
      longest_r_gap = (r_gap > longest_r_gap) ? r_gap : longest_r_gap;

      // Address accepted
      if (i_arvalid && o_arready) begin
        int job, plane, row, column;
        int kind;
        int fail_pct;
        bit slow;
        if (busy[i_arid]) begin
          o_fails++;
          $display("FAIL slave: ARID %0d reused before the RLAST of its burst %h", i_arid,
                   addr[i_arid]);
        end
        if (int'(i_arid) >= ID_LIMIT) begin
          o_fails++;
          $display("FAIL slave: ARID %0d above the reorder slots", i_arid);
        end
        busy[i_arid]  = 1'b1;
        addr[i_arid]  = longint'(i_araddr);
        last[i_arid]  = int'(i_arlen);
        beat[i_arid]  = 0;
        due[i_arid]   = now + longint'(pick(i_lat_min, i_lat_max));
        slow          = longint'(i_araddr) == i_slow_addr;
        if (slow) begin
          due[i_arid] = now + longint'(i_slow_latency);
        end
        order[i_arid] = accepted++;
        last_ar       = now;
        for (int i = 0; i < BURST_BEATS; i++) begin
          err_beat[i_arid][i] = 1'b0;
        end
        arrived[longint'(i_araddr)] = 0;
        o_outstanding++;
        if (o_outstanding > ID_LIMIT) begin
          o_fails++;
          $display("FAIL slave: %0d IDs in flight", o_outstanding);
        end
        void'(decode(longint'(i_araddr), job, plane, row, column));
        kind     = (plane >= POSE_PLANE) ? 3 : (plane >= REF_PLANES) ? 2 : (plane % 3 == 2) ? 1 : 0;
        fail_pct = (kind == 2 && i_err_knot_pct >= 0) ? i_err_knot_pct :
                   (kind == 3 && i_err_pose_pct >= 0) ? i_err_pose_pct : i_err_pct;
        // The slow burst fails on its RLAST beat.
        if (slow || pick(0, 99) < fail_pct) begin
          err_beat[i_arid][slow ? int'(i_arlen) : pick(0, int'(i_arlen))] = 1'b1;
          if (i_err_multi) begin
            for (int i = 0; i <= int'(i_arlen); i++) begin
              err_beat[i_arid][i] |= (pick(0, 3) == 0);
            end
          end
          err_burst[longint'(i_araddr)] = 1'b1;
          if (job >= 0) begin
            err_injected[job%2]++;
            err_job[job]++;
            err_kind[kind]++;
          end
        end
      end

      // Beat taken
      if (o_rvalid && i_rready) begin
        if (previous >= 0 && previous != current && busy[previous] &&
            order[previous] == previous_order) begin
          id_switches++;
        end
        previous       = current;
        previous_order = order[current];
        arrived[addr[current]]++;
        beat[current]++;
        if (beat[current] > last[current]) begin
          if (older_busy(current, 1'b0)) begin
            overtakes++;
          end
          if (last[current] < BURST_BEATS - 1 && older_busy(current, 1'b1)) begin
            short_ahead++;
          end
          busy[current] = 1'b0;
          locked        = -1;
          o_outstanding--;
          if (draining) begin
            drained++;
            reversed_run = (drained > reversed_run) ? drained : reversed_run;
          end
        end
        current = -1;
      end

      // Reversed order returns a batch once the IDs run out or the requests pause
      if (i_order == ORDER_REVERSE) begin
        if (o_outstanding == 0) begin
          draining = 1'b0;
          drained  = 0;
        end else if (o_outstanding >= ID_LIMIT || now - last_ar >= longint'(QUIET_CYCLES)) begin
          draining = 1'b1;
        end
      end

      // Long stalls
      if (ar_hold > 0) begin
        ar_hold--;
      end else if (pick(0, 999) < i_hold_per_mille) begin
        ar_hold = pick(i_hold_max / 4, i_hold_max);
      end
      if (r_hold > 0) begin
        r_hold--;
      end else if (pick(0, 999) < i_hold_per_mille) begin
        r_hold = pick(i_hold_max / 4, i_hold_max);
      end

      // Next beat
      if (!(o_rvalid && !i_rready)) begin
        int chosen;
        chosen = (r_hold == 0 && pick(0, 99) >= i_gap_pct) ? choose() : -1;
        if (chosen >= 0) begin
          longint beat_addr_now;
          current       = chosen;
          beat_addr_now = addr[current] + longint'(beat[current]) * 32;
          if (i_order != ORDER_RANDOM) begin
            locked = current;
          end
          for (int i = 0; i < 16; i++) begin
            o_rdata[16*i+:16] <= mem_word(beat_addr_now + longint'(2 * i));
          end
          o_rvalid <= 1'b1;
          o_rid    <= RD_ID_BITS'(current);
          o_rlast  <= (beat[current] == last[current]);
          o_rresp  <= err_beat[current][beat[current]] ? error_response() : AXI_RESP_OKAY;
        end else begin
          o_rvalid <= 1'b0;
          o_rlast  <= 1'b0;
        end
      end

      o_arready <= (ar_hold == 0) && (pick(0, 99) < i_arready_pct);
    end
  end

endmodule
