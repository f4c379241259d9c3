# ============================================================================
# constraints.sdc : omq_top timing constraints, ASAP7 slow corner
# ============================================================================

# Times are in picoseconds
set clk_period 2500
set clk_port   clk
set io_delay   500

create_clock -name clk -period $clk_period [get_ports $clk_port]

# ----------------------------------------------------------------------------
# Inputs and outputs
# ----------------------------------------------------------------------------

# The AXI4, AXI4-Lite and Q-channel ports connect to an interconnect on the
# same clock. A fifth of the period is left outside the block for clock to
# output and wiring on each side, so the block owns 2.0 ns of every path
# that crosses its boundary.
set async_inputs {}
set data_inputs  {}
foreach port [all_inputs -no_clocks] {
  if {[get_name $port] in {rst_n qreqn}} {
    lappend async_inputs $port
  } else {
    lappend data_inputs $port
  }
}

set_input_delay  $io_delay -clock clk $data_inputs
set_output_delay $io_delay -clock clk [all_outputs]

# rst_n and qreqn are synchronized inside the block. The reset network is
# unbuffered before placement, so it is left to timing after CTS.
if {[llength $async_inputs] > 0} {
  set_false_path -from $async_inputs
}
