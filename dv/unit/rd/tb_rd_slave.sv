// ============================================================================
// tb_rd_slave.sv : AXI4 read slave model with reordering
// ============================================================================

module tb_rd_slave
  import fdb_pkg::*;
  import tb_rd_pkg::*;
(
    input  logic                     i_clk,
    input  logic                     i_rst_n,
    input  int                       i_lat_min,
    input  int                       i_lat_max,
    input  int                       i_arready_pct,
    input  int                       i_gap_pct,
    input  int                       i_err_pct,
    input  logic                     i_arvalid,
    output logic                     o_arready,
    input  logic [   RD_ID_BITS-1:0] i_arid,
    input  logic [AXI_ADDR_BITS-1:0] i_araddr,
    input  logic [ AXI_LEN_BITS-1:0] i_arlen,
    output logic                     o_rvalid,
    input  logic                     i_rready,
    output logic [   RD_ID_BITS-1:0] o_rid,
    output logic [AXI_DATA_BITS-1:0] o_rdata,
    output logic [              1:0] o_rresp,
    output logic                     o_rlast,
    output int                       o_outstanding,
    output int                       o_fails
);

  localparam logic [1:0] RESP_DECERR = 2'b11;

  bit     busy    [RD_OUTSTANDING];
  longint addr    [RD_OUTSTANDING];
  int     last    [RD_OUTSTANDING];
  int     beat    [RD_OUTSTANDING];
  int     err_beat[RD_OUTSTANDING];
  longint due     [RD_OUTSTANDING];
  longint now;
  int     current;

  function automatic int pick(int lo, int hi);
    return lo + int'($urandom % 32'(hi - lo + 1));
  endfunction

  always @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int s = 0; s < RD_OUTSTANDING; s++) begin
        busy[s] = 1'b0;
      end
      now           = 0;
      current       = -1;
      o_outstanding = 0;
      o_fails       = 0;
      o_arready <= 1'b0;
      o_rvalid  <= 1'b0;
      o_rlast   <= 1'b0;
    end else begin
      now++;

      // Address accepted
      if (i_arvalid && o_arready) begin
        int job, plane, row, column;
        if (busy[i_arid]) begin
          o_fails++;
          $display("FAIL slave: ARID %0d reused while outstanding", i_arid);
        end
        busy[i_arid] = 1'b1;
        addr[i_arid] = longint'(i_araddr);
        last[i_arid] = int'(i_arlen);
        beat[i_arid] = 0;
        due[i_arid] = now + longint'(pick(i_lat_min, i_lat_max));
        err_beat[i_arid] = -1;
        o_outstanding++;
        if (pick(0, 99) < i_err_pct) begin
          err_beat[i_arid] = pick(0, int'(i_arlen));
          err_burst[longint'(i_araddr)] = 1'b1;
          if (decode(longint'(i_araddr), job, plane, row, column)) begin
            err_injected[job%2]++;
          end
        end
      end

      // Beat taken
      if (o_rvalid && i_rready) begin
        beat[current]++;
        if (beat[current] > last[current]) begin
          busy[current] = 1'b0;
          o_outstanding--;
        end
        current = -1;
      end

      // Next beat, from any burst whose latency has passed
      if (!(o_rvalid && !i_rready)) begin
        int ready_ids[$];
        ready_ids.delete();
        for (int s = 0; s < RD_OUTSTANDING; s++) begin
          if (busy[s] && due[s] <= now) begin
            ready_ids.push_back(s);
          end
        end
        if (ready_ids.size() != 0 && pick(0, 99) >= i_gap_pct) begin
          longint beat_addr_now;
          current       = ready_ids[pick(0, ready_ids.size()-1)];
          beat_addr_now = addr[current] + longint'(beat[current]) * 32;
          for (int i = 0; i < 16; i++) begin
            o_rdata[16*i+:16] <= mem_word(beat_addr_now + longint'(2 * i));
          end
          o_rvalid <= 1'b1;
          o_rid    <= RD_ID_BITS'(current);
          o_rlast  <= (beat[current] == last[current]);
          if (beat[current] == err_beat[current]) begin
            o_rresp <= (pick(0, 1) == 0) ? AXI_RESP_SLVERR : RESP_DECERR;
          end else begin
            o_rresp <= AXI_RESP_OKAY;
          end
        end else begin
          o_rvalid <= 1'b0;
          o_rlast  <= 1'b0;
        end
      end

      o_arready <= (pick(0, 99) < i_arready_pct);
    end
  end

endmodule
