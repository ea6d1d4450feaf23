// ============================================================================
// fdb_ctrl_csr.sv : AXI4-Lite register slave front end
// ============================================================================

module fdb_ctrl_csr
  import fdb_pkg::*;
#(
    parameter int STRB_BITS      = CSR_DATA_BITS / 8,
    parameter int WORD_ADDR_BITS = CSR_ADDR_BITS - 2
) (
    input logic i_clk,
    input logic i_rst_n,

    input  logic                     i_csr_awvalid,
    output logic                     o_csr_awready,
    /* verilator lint_off UNUSEDSIGNAL */
    // Registers are whole words, the byte address bits are ignored
    input  logic [CSR_ADDR_BITS-1:0] i_csr_awaddr,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                     i_csr_wvalid,
    output logic                     o_csr_wready,
    input  logic [CSR_DATA_BITS-1:0] i_csr_wdata,
    input  logic [    STRB_BITS-1:0] i_csr_wstrb,
    output logic                     o_csr_bvalid,
    input  logic                     i_csr_bready,
    output logic [              1:0] o_csr_bresp,
    input  logic                     i_csr_arvalid,
    output logic                     o_csr_arready,
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic [CSR_ADDR_BITS-1:0] i_csr_araddr,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                     o_csr_rvalid,
    input  logic                     i_csr_rready,
    output logic [CSR_DATA_BITS-1:0] o_csr_rdata,
    output logic [              1:0] o_csr_rresp,

    output logic                      o_wr_en,
    output logic [WORD_ADDR_BITS-1:0] o_wr_addr,
    output logic [ CSR_DATA_BITS-1:0] o_wr_data,
    output logic [     STRB_BITS-1:0] o_wr_strb,
    input  logic                      i_wr_error,
    output logic                      o_rd_en,
    output logic [WORD_ADDR_BITS-1:0] o_rd_addr,
    input  logic [ CSR_DATA_BITS-1:0] i_rd_data,
    input  logic                      i_rd_error
);

  logic                      aw_held_r;
  logic [WORD_ADDR_BITS-1:0] aw_addr_r;
  logic                      w_held_r;
  logic [ CSR_DATA_BITS-1:0] w_data_r;
  logic [     STRB_BITS-1:0] w_strb_r;
  logic                      b_valid_r;
  logic [               1:0] b_resp_r;
  logic                      ar_held_r;
  logic [WORD_ADDR_BITS-1:0] ar_addr_r;
  logic                      r_valid_r;
  logic [ CSR_DATA_BITS-1:0] r_data_r;
  logic [               1:0] r_resp_r;

  logic                      aw_ready;
  logic                      w_ready;
  logic                      ar_ready;
  logic                      aw_take;
  logic                      w_take;
  logic                      ar_take;
  logic                      commit;

  // ==========================================================================
  // Write channel
  // ==========================================================================
  // Address and data are held separately, so AW and W may arrive in either
  // order. The write commits once both are held and stays single-issue until
  // the response has been taken.
  assign aw_ready = !aw_held_r && !b_valid_r;
  assign w_ready  = !w_held_r && !b_valid_r;
  assign aw_take  = i_csr_awvalid && aw_ready && i_rst_n;
  assign w_take   = i_csr_wvalid && w_ready && i_rst_n;
  assign commit   = aw_held_r && w_held_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      aw_held_r <= 1'b0;
      w_held_r  <= 1'b0;
      b_valid_r <= 1'b0;
      b_resp_r  <= AXI_RESP_OKAY;
    end else begin
      if (aw_take) begin
        aw_held_r <= 1'b1;
      end else if (commit) begin
        aw_held_r <= 1'b0;
      end

      if (w_take) begin
        w_held_r <= 1'b1;
      end else if (commit) begin
        w_held_r <= 1'b0;
      end

      if (commit) begin
        b_valid_r <= 1'b1;
        b_resp_r  <= i_wr_error ? AXI_RESP_SLVERR : AXI_RESP_OKAY;
      end else if (i_csr_bready) begin
        b_valid_r <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (aw_take) begin
      aw_addr_r <= i_csr_awaddr[CSR_ADDR_BITS-1:2];
    end
    if (w_take) begin
      w_data_r <= i_csr_wdata;
      w_strb_r <= i_csr_wstrb;
    end
  end

  assign o_csr_awready = aw_ready && i_rst_n;
  assign o_csr_wready  = w_ready && i_rst_n;
  assign o_csr_bvalid  = b_valid_r && i_rst_n;
  assign o_csr_bresp   = b_resp_r;

  assign o_wr_en       = commit;
  assign o_wr_addr     = aw_addr_r;
  assign o_wr_data     = w_data_r;
  assign o_wr_strb     = w_strb_r;

  // ==========================================================================
  // Read channel
  // ==========================================================================
  assign ar_ready      = !ar_held_r && !r_valid_r;
  assign ar_take       = i_csr_arvalid && ar_ready && i_rst_n;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ar_held_r <= 1'b0;
      r_valid_r <= 1'b0;
      r_data_r  <= '0;
      r_resp_r  <= AXI_RESP_OKAY;
    end else begin
      ar_held_r <= ar_take;

      if (ar_held_r) begin
        r_valid_r <= 1'b1;
        r_data_r  <= i_rd_error ? '0 : i_rd_data;
        r_resp_r  <= i_rd_error ? AXI_RESP_SLVERR : AXI_RESP_OKAY;
      end else if (i_csr_rready) begin
        r_valid_r <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (ar_take) begin
      ar_addr_r <= i_csr_araddr[CSR_ADDR_BITS-1:2];
    end
  end

  assign o_csr_arready = ar_ready && i_rst_n;
  assign o_csr_rvalid  = r_valid_r && i_rst_n;
  assign o_csr_rdata   = r_data_r;
  assign o_csr_rresp   = r_resp_r;

  assign o_rd_en       = ar_held_r;
  assign o_rd_addr     = ar_addr_r;

  // ==========================================================================
  // Assertions
  // ==========================================================================
`ifndef SYNTHESIS
  a_commit_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) commit |-> !b_valid_r)
  else $error("write committed while a response is pending");
  a_b_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (o_csr_bvalid && !i_csr_bready) |=> (o_csr_bvalid && $stable(
      o_csr_bresp
  )))
  else $error("write response changed before it was taken");
  a_r_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (o_csr_rvalid && !i_csr_rready) |=>
      (o_csr_rvalid && $stable(
      o_csr_rdata
  ) && $stable(
      o_csr_rresp
  )))
  else $error("read response changed before it was taken");
  a_one_read :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(ar_held_r && r_valid_r))
  else $error("two reads outstanding");
  a_aw_master :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (i_csr_awvalid && !o_csr_awready) |=> i_csr_awvalid)
  else $error("AWVALID dropped before AWREADY");
  a_w_master :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (i_csr_wvalid && !o_csr_wready) |=> i_csr_wvalid)
  else $error("WVALID dropped before WREADY");
  a_ar_master :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (i_csr_arvalid && !o_csr_arready) |=> i_csr_arvalid)
  else $error("ARVALID dropped before ARREADY");
  a_reset_quiet :
  assert property (@(posedge i_clk)
    !i_rst_n |-> !(o_csr_awready || o_csr_wready || o_csr_arready ||
                   o_csr_bvalid || o_csr_rvalid))
  else $error("CSR handshake active during reset");
`endif

endmodule
