// ============================================================================
// fdb_ram_1r1w.sv : one-read one-write RAM wrapper
// ============================================================================

module fdb_ram_1r1w #(
  parameter int WIDTH = 32,
  parameter int DEPTH = 64,
  parameter int ADDR_BITS = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
  input  logic                 i_clk,
  input  logic                 i_wen,
  input  logic [ADDR_BITS-1:0] i_waddr,
  input  logic [WIDTH-1:0]     i_wdata,
  input  logic                 i_ren,
  input  logic [ADDR_BITS-1:0] i_raddr,
  output logic [WIDTH-1:0]     o_rdata
);

  // Read data appears one cycle after i_ren and holds until the next read.
  // A read and a write of one address in the same cycle return the old word.

  // ==========================================================================
  // Storage selection
  // ==========================================================================
  localparam int FLOP_MAX_BITS = 4096;
  // LARGE is read only when a macro or box define selects the storage style
  /* verilator lint_off UNUSEDPARAM */
  localparam bit LARGE         = (WIDTH * DEPTH) > FLOP_MAX_BITS;
  /* verilator lint_on UNUSEDPARAM */

  typedef enum int {
    STYLE_FLOPS,
    STYLE_MACROS,
    STYLE_BOX
  } style_e;

`ifdef FDB_SRAM_MACROS
  localparam style_e STYLE = LARGE ? STYLE_MACROS : STYLE_FLOPS;
`elsif FDB_SRAM_BOXES
  localparam style_e STYLE = LARGE ? STYLE_BOX : STYLE_FLOPS;
`else
  localparam style_e STYLE = STYLE_FLOPS;
`endif

  // ==========================================================================
  // Macro tiling
  // ==========================================================================
  // Register file macros of the ASAP7 platform. The 128x64 register file is
  // left out because its M4 power shapes end 0.024 um from its pins, where
  // wide M4 needs 0.072 um, so the router cannot reach a third of its pins
  // without a spacing violation.
  //
  // The floor area counts the 6 um placement halo around each macro, in
  // 0.001 um2, because the halos and not the macros fill a macro-heavy die.
  localparam int MACRO_KINDS = 2;
  localparam int MACRO_DEPTH [MACRO_KINDS] = '{64, 32};
  localparam int MACRO_WIDTH [MACRO_KINDS] = '{64, 46};
  localparam int MACRO_FLOOR [MACRO_KINDS] = '{814400, 520704};

  function automatic int smallest_kind();
    int     best;
    int     rows;
    int     cols;
    longint best_area;
    longint area;
    best      = 0;
    best_area = 0;
    for (int kind = 0; kind < MACRO_KINDS; kind++) begin
      rows = (DEPTH + MACRO_DEPTH[kind] - 1) / MACRO_DEPTH[kind];
      cols = (WIDTH + MACRO_WIDTH[kind] - 1) / MACRO_WIDTH[kind];
      area = longint'(rows * cols) * longint'(MACRO_FLOOR[kind]);
      if (kind == 0 || area < best_area) begin
        best      = kind;
        best_area = area;
      end
    end
    return best;
  endfunction

  localparam int KIND         = smallest_kind();
  localparam int MD           = MACRO_DEPTH[KIND];
  localparam int MW           = MACRO_WIDTH[KIND];
  localparam int MA           = $clog2(MD);
  localparam int ROWS         = (DEPTH + MD - 1) / MD;
  localparam int COLS         = (WIDTH + MW - 1) / MW;
  localparam int ROW_BITS     = (ADDR_BITS > MA) ? ADDR_BITS - MA : 1;
  localparam int ROW_SLOTS    = 1 << ROW_BITS;
  localparam int LOW_BITS     = (ADDR_BITS < MA) ? ADDR_BITS : MA;
  localparam int TILED_WIDTH  = COLS * MW;

  if (STYLE == STYLE_FLOPS) begin : g_flops

    logic [WIDTH-1:0] mem_r [DEPTH];
    logic [WIDTH-1:0] rdata_r;

    always_ff @(posedge i_clk) begin
      if (i_wen) begin
        mem_r[i_waddr] <= i_wdata;
      end
      if (i_ren) begin
        rdata_r <= mem_r[i_raddr];
      end
    end

    assign o_rdata = rdata_r;

  end else if (STYLE == STYLE_BOX) begin : g_box

    fdb_ram_box #(
      .WIDTH    (WIDTH),
      .DEPTH    (DEPTH),
      .ADDR_BITS(ADDR_BITS)
    ) u_box (
      .i_clk  (i_clk),
      .i_wen  (i_wen),
      .i_waddr(i_waddr),
      .i_wdata(i_wdata),
      .i_ren  (i_ren),
      .i_raddr(i_raddr),
      .o_rdata(o_rdata)
    );

  end else begin : g_macros

    // The macros give no defined result for a read and a write of one word
    // at one edge, and their output is not held after a cycle without a read.
    // Writes are therefore delayed by one cycle in pend_*_r, a read of the
    // pending word is served from that register, and the last read word is
    // held in side_r.

    logic                 pend_valid_r;
    logic [ADDR_BITS-1:0] pend_addr_r;
    logic [WIDTH-1:0]     pend_data_r;
    logic                 side_sel_r;
    logic [WIDTH-1:0]     side_r;
    logic [ROW_BITS-1:0]  read_row_r;
    logic                 pend_hit;

    logic [ROW_BITS-1:0]    read_row;
    logic [ROW_BITS-1:0]    write_row;
    logic [MA-1:0]          macro_raddr;
    logic [MA-1:0]          macro_waddr;
    logic [TILED_WIDTH-1:0] macro_wdata;
    logic [TILED_WIDTH-1:0] row_rdata [ROW_SLOTS];
    logic [WIDTH-1:0]       macro_rdata;

    // Address split
    if (ADDR_BITS > MA) begin : g_rows
      assign read_row  = i_raddr[ADDR_BITS-1:MA];
      assign write_row = pend_addr_r[ADDR_BITS-1:MA];
    end else begin : g_one_row
      assign read_row  = '0;
      assign write_row = '0;
    end

    assign macro_raddr = MA'(i_raddr[LOW_BITS-1:0]);
    assign macro_waddr = MA'(pend_addr_r[LOW_BITS-1:0]);
    assign macro_wdata = TILED_WIDTH'(pend_data_r);

    // Write delay and read bypass
    assign pend_hit = pend_valid_r && (i_raddr == pend_addr_r);

    always_ff @(posedge i_clk) begin
      pend_valid_r <= i_wen;
      if (i_wen) begin
        pend_addr_r <= i_waddr;
        pend_data_r <= i_wdata;
      end

      // side_r takes the pending word on every read, so that its enable does
      // not wait for the address compare. It is only selected on a hit.
      if (i_ren) begin
        read_row_r <= read_row;
        side_sel_r <= pend_hit;
        side_r     <= pend_data_r;
      end else begin
        side_sel_r <= 1'b1;
        if (!side_sel_r) begin
          side_r <= macro_rdata;
        end
      end
    end

    // Tiles
    for (genvar row = 0; row < ROW_SLOTS; row++) begin : g_row
      if (row < ROWS) begin : g_used
        logic row_ren;
        logic row_wen;

        assign row_ren = i_ren && (read_row == ROW_BITS'(row));
        assign row_wen = pend_valid_r && (write_row == ROW_BITS'(row));

        for (genvar col = 0; col < COLS; col++) begin : g_col
          if (KIND == 0) begin : g_64x64
            fakeregfile_64x64 u_macro (
              .rdata_out(row_rdata[row][col*MW+:MW]),
              .raddr_in (macro_raddr),
              .ren_in   (row_ren),
              .wdata_in (macro_wdata[col*MW+:MW]),
              .waddr_in (macro_waddr),
              .wen_in   (row_wen),
              .wmask_in ({MW{1'b1}}),
              .rclk     (i_clk),
              .wclk     (i_clk)
            );
          end else begin : g_32x46
            fakeregfile_32x46 u_macro (
              .rdata_out(row_rdata[row][col*MW+:MW]),
              .raddr_in (macro_raddr),
              .ren_in   (row_ren),
              .wdata_in (macro_wdata[col*MW+:MW]),
              .waddr_in (macro_waddr),
              .wen_in   (row_wen),
              .wmask_in ({MW{1'b1}}),
              .rclk     (i_clk),
              .wclk     (i_clk)
            );
          end
        end
      end else begin : g_unused
        assign row_rdata[row] = '0;
      end
    end

    // Read data
    assign macro_rdata = row_rdata[read_row_r][WIDTH-1:0];
    assign o_rdata     = side_sel_r ? side_r : macro_rdata;

  end

  // ==========================================================================
  // Assertions
  // ==========================================================================
`ifndef SYNTHESIS
  a_waddr_range : assert property (@(posedge i_clk) i_wen |-> (int'(i_waddr) < DEPTH))
    else $error("write address out of range");
  a_raddr_range : assert property (@(posedge i_clk) i_ren |-> (int'(i_raddr) < DEPTH))
    else $error("read address out of range");
`endif

endmodule
