// ============================================================================
// tb_xstart.sv : control outputs of the netlist after reset from X
// ============================================================================

module tb_xstart;
  import fdb_pkg::*;

  localparam int RESET_CYCLES = 16;
  localparam int CHECK_CYCLES = 256;

  logic                     clk;
  logic                     rst_n;

  // CSR slave
  logic                     csr_awready;
  logic                     csr_wready;
  logic                     csr_bvalid;
  logic [1:0]               csr_bresp;
  logic                     csr_arready;
  logic                     csr_rvalid;
  logic [CSR_DATA_BITS-1:0] csr_rdata;
  logic [1:0]               csr_rresp;

  // Read master
  logic                     rd_arvalid;
  logic [RD_ID_BITS-1:0]    rd_arid;
  logic [AXI_ADDR_BITS-1:0] rd_araddr;
  logic [AXI_LEN_BITS-1:0]  rd_arlen;
  logic [2:0]               rd_arsize;
  logic [1:0]               rd_arburst;
  logic                     rd_rready;

  // Write master
  logic                     wr_awvalid;
  logic [WR_ID_BITS-1:0]    wr_awid;
  logic [AXI_ADDR_BITS-1:0] wr_awaddr;
  logic [AXI_LEN_BITS-1:0]  wr_awlen;
  logic [2:0]               wr_awsize;
  logic [1:0]               wr_awburst;
  logic                     wr_wvalid;
  logic [AXI_DATA_BITS-1:0] wr_wdata;
  logic [AXI_STRB_BITS-1:0] wr_wstrb;
  logic                     wr_wlast;
  logic                     wr_bready;

  // Compositor and interrupt
  logic [1:0][15:0]         eye_rows;
  logic [1:0][SEQ_BITS-1:0] eye_seq;
  logic                     frame_done;
  logic                     irq;

  fdb_top u_dut (
      .i_clk            (clk),
      .i_rst_n          (rst_n),
      .i_csr_awvalid    (1'b0),
      .o_csr_awready    (csr_awready),
      .i_csr_awaddr     ('0),
      .i_csr_awprot     ('0),
      .i_csr_wvalid     (1'b0),
      .o_csr_wready     (csr_wready),
      .i_csr_wdata      ('0),
      .i_csr_wstrb      ('0),
      .o_csr_bvalid     (csr_bvalid),
      .i_csr_bready     (1'b1),
      .o_csr_bresp      (csr_bresp),
      .i_csr_arvalid    (1'b0),
      .o_csr_arready    (csr_arready),
      .i_csr_araddr     ('0),
      .i_csr_arprot     ('0),
      .o_csr_rvalid     (csr_rvalid),
      .i_csr_rready     (1'b1),
      .o_csr_rdata      (csr_rdata),
      .o_csr_rresp      (csr_rresp),
      .o_rd_arvalid     (rd_arvalid),
      .i_rd_arready     (1'b1),
      .o_rd_arid        (rd_arid),
      .o_rd_araddr      (rd_araddr),
      .o_rd_arlen       (rd_arlen),
      .o_rd_arsize      (rd_arsize),
      .o_rd_arburst     (rd_arburst),
      .i_rd_rvalid      (1'b0),
      .o_rd_rready      (rd_rready),
      .i_rd_rid         ('0),
      .i_rd_rdata       ('0),
      .i_rd_rresp       ('0),
      .i_rd_rlast       (1'b0),
      .o_wr_awvalid     (wr_awvalid),
      .i_wr_awready     (1'b1),
      .o_wr_awid        (wr_awid),
      .o_wr_awaddr      (wr_awaddr),
      .o_wr_awlen       (wr_awlen),
      .o_wr_awsize      (wr_awsize),
      .o_wr_awburst     (wr_awburst),
      .o_wr_wvalid      (wr_wvalid),
      .i_wr_wready      (1'b1),
      .o_wr_wdata       (wr_wdata),
      .o_wr_wstrb       (wr_wstrb),
      .o_wr_wlast       (wr_wlast),
      .i_wr_bvalid      (1'b0),
      .o_wr_bready      (wr_bready),
      .i_wr_bid         ('0),
      .i_wr_bresp       ('0),
      .i_isp_frame_start('0),
      .i_isp_row_done   ('0),
      .o_eye_rows       (eye_rows),
      .o_eye_seq        (eye_seq),
      .o_frame_done     (frame_done),
      .o_irq            (irq)
  );

  // ==========================================================================
  // Clock and reset
  // ==========================================================================
  initial begin
    clk = 1'b0;
    forever #1111 clk = ~clk;
  end

  // Every register starts at X, as no netlist register has an initial value.
  initial begin
    rst_n = 1'b0;
    repeat (RESET_CYCLES) @(posedge clk);
    #100 rst_n = 1'b1;
  end

  // ==========================================================================
  // Checks
  // ==========================================================================
  logic [11:0] control;
  int          errors = 0;
  int          cycle = 0;

  assign control = {csr_awready, csr_wready, csr_bvalid, csr_arready, csr_rvalid, rd_arvalid,
                    rd_rready, wr_awvalid, wr_wvalid, wr_bready, irq, frame_done};

  // A run whose outputs are known before the first edge did not start from X.
  initial begin
    #10;
    if (!$isunknown(control)) begin
      $error("control outputs known before the first clock edge (%b)", control);
      errors++;
    end
  end

  always @(posedge clk) begin
    if (rst_n) begin
      cycle <= cycle + 1;
      if ($isunknown({csr_awready, csr_wready, csr_bvalid, csr_arready, csr_rvalid})) begin
        $error("cycle %0d after reset: CSR handshake outputs unknown (%b)", cycle,
               {csr_awready, csr_wready, csr_bvalid, csr_arready, csr_rvalid});
        errors++;
      end
      if ($isunknown({rd_arvalid, rd_rready, wr_awvalid, wr_wvalid, wr_bready})) begin
        $error("cycle %0d after reset: AXI master handshake outputs unknown (%b)", cycle,
               {rd_arvalid, rd_rready, wr_awvalid, wr_wvalid, wr_bready});
        errors++;
      end
      if ($isunknown({irq, frame_done, eye_rows, eye_seq})) begin
        $error("cycle %0d after reset: o_irq %b, o_frame_done %b, o_eye_rows %h, o_eye_seq %h",
               cycle, irq, frame_done, eye_rows, eye_seq);
        errors++;
      end
      if (cycle == CHECK_CYCLES) begin
        if (errors == 0) begin
          $display("PASS: control outputs known for %0d cycles after reset", CHECK_CYCLES);
        end
        $finish;
      end
    end
  end

endmodule
