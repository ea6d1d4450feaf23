# ============================================================================
# fdb.sdc : timing constraints of Farandole-DIBR and its units
# ============================================================================

# Times are in ps and loads in fF, the units of the ASAP7 cell libraries.

# ----------------------------------------------------------------------------
# Clock
# ----------------------------------------------------------------------------
set clock_period        2222

create_clock -name i_clk -period $clock_period [get_ports i_clk]

# Room for clock skew and jitter until the clock tree is built
set hold_uncertainty    10

set_clock_uncertainty -setup 50 [get_clocks i_clk]
set_clock_uncertainty -hold  $hold_uncertainty [get_clocks i_clk]

# Routing moved a hold path into a register file write pin of fdb_rd from met
# to -0.1 ps, after hold repair on placement estimates. Hold at both clock pins
# of every register file macro is therefore timed with 20 ps more uncertainty.
set macro_hold_margin   20
set macro_clock_pins    {}

foreach cell [get_cells -quiet -hierarchical -filter "ref_name =~ fakeregfile*"] {
  foreach pin [get_pins -of_objects $cell] {
    if {[get_name $pin] in {rclk wclk}} {
      lappend macro_clock_pins $pin
    }
  }
}
if {[llength $macro_clock_pins] > 0} {
  set_clock_uncertainty -hold [expr {$hold_uncertainty + $macro_hold_margin}] $macro_clock_pins
}

# ----------------------------------------------------------------------------
# Port budgets
# ----------------------------------------------------------------------------
# The neighbour of every port is taken to spend 30% of the period on its side
# of the path (clock to output and wire, or wire, logic and setup). Minimum
# delays are the fastest register clock-to-output (40) and a receiving
# register's hold time (20), so hold is timed on every port.
set input_delay_max     667
set input_delay_min     40
set output_delay_max    667
set output_delay_min    -20

# The synchronous reset arrives straight from a reset register at the block
# edge, so its fan-out tree gets most of the period.
set reset_delay_max     300
set reset_delay_min     40

set data_inputs         [all_inputs -no_clocks]

set_input_delay  -max $input_delay_max  -clock i_clk $data_inputs
set_input_delay  -min $input_delay_min  -clock i_clk $data_inputs
set_input_delay  -max $reset_delay_max  -clock i_clk [get_ports i_rst_n]
set_input_delay  -min $reset_delay_min  -clock i_clk [get_ports i_rst_n]
set_output_delay -max $output_delay_max -clock i_clk [all_outputs]
set_output_delay -min $output_delay_min -clock i_clk [all_outputs]

# ----------------------------------------------------------------------------
# Unit inputs driven inside the block
# ----------------------------------------------------------------------------
# A unit laid out alone has inputs that are not ports of the block. Each is
# driven by a register of a neighbouring unit on the block's own clock tree, so
# its minimum delay is counted from the clock at a register of the unit. With
# ideal clocks any register serves, and this is the same budget as above. Once
# the clock tree is built, the layout flow moves the reference to the register
# clock pin of least latency before each hold repair, because a later
# reference would lend every input path its lag as hold slack. The hold
# uncertainty covers the skew between the neighbour's register and that
# earliest one. The list must name every data input of fdb_top, because an
# input left out would be timed as driven from the tree.
set block_inputs {
  i_csr_awvalid i_csr_awaddr i_csr_awprot i_csr_wvalid i_csr_wdata i_csr_wstrb
  i_csr_bready i_csr_arvalid i_csr_araddr i_csr_arprot i_csr_rready
  i_rd_arready i_rd_rvalid i_rd_rid i_rd_rdata i_rd_rresp i_rd_rlast
  i_wr_awready i_wr_wready i_wr_bvalid i_wr_bid i_wr_bresp
  i_isp_frame_start i_isp_row_done
}

set unit_inputs {}
foreach port [all_inputs -no_clocks] {
  set bus [regsub {\[[0-9]+\]$} [get_name $port] {}]
  if {$bus ni $block_inputs && $bus ne "i_rst_n"} {
    lappend unit_inputs $port
  }
}

set tree_registers [all_registers -edge_triggered -clock_pins]
if {[llength $unit_inputs] > 0 && [llength $tree_registers] > 0} {
  set_input_delay -min $input_delay_min -clock i_clk \
    -reference_pin [lindex $tree_registers 0] $unit_inputs
}

# ----------------------------------------------------------------------------
# Port drive and load
# ----------------------------------------------------------------------------
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs
set_load 4 [all_outputs]
