// ============================================================================
// tb_fdb_ctrl_held_fv.sv : register writes and pushes under the checks
// ============================================================================

module tb_fdb_ctrl_held_fv;
  import fdb_pkg::*;

  localparam int CYCLES = 100_000;
  localparam int STRB_BITS = CSR_DATA_BITS / 8;

  logic                     clk;
  logic                     rst_n;
  logic                     awvalid;
  logic [CSR_ADDR_BITS-1:0] awaddr;
  logic                     wvalid;
  logic [CSR_DATA_BITS-1:0] wdata;
  logic [    STRB_BITS-1:0] wstrb;
  logic                     bready;
  logic                     arvalid;
  logic [CSR_ADDR_BITS-1:0] araddr;
  logic                     rready;
  logic                     take;

  fdb_ctrl_held_fv u_fv (
      .i_clk        (clk),
      .i_rst_n      (rst_n),
      .i_csr_awvalid(awvalid),
      .i_csr_awaddr (awaddr),
      .i_csr_wvalid (wvalid),
      .i_csr_wdata  (wdata),
      .i_csr_wstrb  (wstrb),
      .i_csr_bready (bready),
      .i_csr_arvalid(arvalid),
      .i_csr_araddr (araddr),
      .i_csr_rready (rready),
      .i_take       (take)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  // ==========================================================================
  // Register writes
  // ==========================================================================
  typedef struct {
    logic [CSR_ADDR_BITS-1:0] addr;
    logic [CSR_DATA_BITS-1:0] data;
  } write_t;

  write_t queue[$];

  // A job that passes the push checks
  task automatic stage_valid_job();
    for (int cam = 0; cam < 4; cam++) begin
      queue.push_back('{CSR_CAM_BASE + CSR_ADDR_BITS'(cam * CAM_STRIDE), 32'(512) << INTR_FRAC});
      queue.push_back('{CSR_CAM_BASE + CSR_ADDR_BITS'(cam * CAM_STRIDE + 4), 32'(512) << INTR_FRAC
                      });
    end
    queue.push_back('{CSR_NEAR, 32'(100) << PLANE_FRAC});
    queue.push_back('{CSR_FAR, 32'(10_000) << PLANE_FRAC});
    queue.push_back('{CSR_SIZE, {16'd64, 16'(MAX_WIDTH)}});
    queue.push_back('{CSR_HOLE, 32'h0000_0020});
    for (int plane = 0; plane < NUM_PLANES; plane++) begin
      queue.push_back('{CSR_PLANE_BASE + CSR_ADDR_BITS'(plane * PLANE_STRIDE + 8), 32'h0001_0000});
    end
  endtask

  // Fields that the push checks do not read, with random data, and pushes
  task automatic random_write();
    int pick;
    pick = $urandom_range(0, 9);
    if (pick < 4) begin
      queue.push_back('{CSR_CTRL, 32'(1 << CTRL_PUSH)});
    end else if (pick < 7) begin
      queue.push_back('{
                      CSR_CAM_BASE
                      +
                      CSR_ADDR_BITS
                      '(
                      $urandom_range(0, 3) * CAM_STRIDE + 4 * $urandom_range(4, 15)
                      ),
                      $urandom});
    end else if (pick < 9) begin
      queue.push_back(
          '{CSR_PLANE_BASE + CSR_ADDR_BITS'($urandom_range(0, NUM_PLANES - 1) * PLANE_STRIDE),
          $urandom & ~32'hFF});
    end else begin
      queue.push_back('{CSR_BLEND_THR, $urandom});
    end
  endtask

  logic aw_todo;
  logic w_todo;
  logic aw_fire;
  logic w_fire;
  logic ar_fire;

  always @(posedge clk) begin
    aw_fire <= awvalid && u_fv.u_dut.o_csr_awready;
    w_fire  <= wvalid && u_fv.u_dut.o_csr_wready;
    ar_fire <= arvalid && u_fv.u_dut.o_csr_arready;
  end

  int resets;
  int writes;
  int pushes;
  int held_checks;

  initial begin
    resets      = 0;
    writes      = 0;
    pushes      = 0;
    held_checks = 0;
    rst_n       = 1'b0;
    awvalid     = 1'b0;
    wvalid      = 1'b0;
    aw_todo     = 1'b0;
    w_todo      = 1'b0;
    awaddr      = '0;
    wdata       = '0;
    wstrb       = '1;
    bready      = 1'b1;
    arvalid     = 1'b0;
    araddr      = '0;
    rready      = 1'b1;
    take        = 1'b0;

    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      @(negedge clk);

      // Channels that handshook at the last edge
      if (aw_fire) begin
        awvalid = 1'b0;
        aw_todo = 1'b0;
      end
      if (w_fire) begin
        wvalid = 1'b0;
        w_todo = 1'b0;
        writes = writes + 1;
      end
      if (ar_fire) begin
        arvalid = 1'b0;
      end

      if (cycle < 2 || $urandom_range(0, 4999) == 0) begin
        rst_n   = 1'b0;
        resets  = resets + 1;
        awvalid = 1'b0;
        wvalid  = 1'b0;
        arvalid = 1'b0;
        aw_todo = 1'b0;
        w_todo  = 1'b0;
        queue.delete();
        stage_valid_job();
      end else begin
        rst_n = 1'b1;
      end

      // Next write, address and data offered in either order
      if (rst_n && !aw_todo && !w_todo && $urandom_range(0, 1) == 0) begin
        if (queue.size() == 0) begin
          random_write();
        end
        awaddr = queue[0].addr;
        wdata  = queue[0].data;
        void'(queue.pop_front());
        aw_todo = 1'b1;
        w_todo  = 1'b1;
      end
      awvalid = awvalid || (aw_todo && $urandom_range(0, 3) != 0);
      wvalid  = wvalid || (w_todo && $urandom_range(0, 3) != 0);

      if (!arvalid && $urandom_range(0, 7) == 0) begin
        arvalid = 1'b1;
        araddr  = CSR_ADDR_BITS'(4 * $urandom_range(0, 1023));
      end
      bready = $urandom_range(0, 3) != 0;
      rready = $urandom_range(0, 3) != 0;
      take   = $urandom_range(0, 7) == 0;
    end

    $display("held sim: %0d cycles, %0d resets, %0d writes, %0d pushes accepted, %0d checked",
             CYCLES, resets, writes, pushes, held_checks);
    $finish;
  end

  always @(posedge clk) begin
    if (rst_n && u_fv.push) begin
      pushes <= pushes + 1;
    end
    if (rst_n && u_fv.push_r) begin
      held_checks <= held_checks + 1;
    end
  end

endmodule
