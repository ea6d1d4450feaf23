// ============================================================================
// fdb_add.sv : Brent-Kung parallel prefix adder
// ============================================================================

module fdb_add #(
    parameter int WIDTH = 32
) (
    input  logic [WIDTH-1:0] i_a,
    input  logic [WIDTH-1:0] i_b,
    input  logic             i_cin,
    output logic [WIDTH-1:0] o_sum
);

  // Every step of the tree is kept through synthesis. Written as a plain +,
  // adds of this width were built as ripple chains sized to the synthesis
  // estimate, and missed the clock in the timing of the netlist.
  localparam int NODES = WIDTH + 1;
  localparam int LEVELS = $clog2(NODES);
  localparam int STEPS = 2 * LEVELS - 1;

  (* keep *)logic [NODES-1:0] group_gen [STEPS+1];
  (* keep *)logic [NODES-1:0] group_prop[STEPS+1];

  // Node 0 is the carry in
  assign group_gen[0]  = {i_a & i_b, i_cin};
  assign group_prop[0] = {i_a ^ i_b, 1'b0};

  // ==========================================================================
  // Prefix tree
  // ==========================================================================
  // The first LEVELS steps combine spans of 1, 2, 4 .. up the tree, and the
  // rest fill in the nodes between on the way down.
  for (genvar step = 0; step < STEPS; step++) begin : g_step
    localparam int SPAN = (step < LEVELS) ? (1 << step) : (1 << (STEPS - 1 - step));
    localparam int FIRST = (step < LEVELS) ? 2 * SPAN - 1 : 3 * SPAN - 1;

    for (genvar node = 0; node < NODES; node++) begin : g_node
      if (node >= FIRST && (node - FIRST) % (2 * SPAN) == 0) begin : g_merge
        assign group_gen[step+1][node] = group_gen[step][node]
                                         | (group_prop[step][node] & group_gen[step][node-SPAN]);
        assign group_prop[step+1][node] = group_prop[step][node] & group_prop[step][node-SPAN];
      end else begin : g_pass
        assign group_gen[step+1][node]  = group_gen[step][node];
        assign group_prop[step+1][node] = group_prop[step][node];
      end
    end
  end

  // ==========================================================================
  // Sum
  // ==========================================================================
  assign o_sum = group_prop[0][NODES-1:1] ^ group_gen[STEPS][NODES-2:0];

endmodule
