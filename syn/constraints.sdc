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

# ----------------------------------------------------------------------------
# Table feed-through ports
# ----------------------------------------------------------------------------

# Two paths cross from omq_tbl to its clients and back within one cycle:
# tbl_req_ready is combinational from the requests, and tbl_alloc_valid
# returns as the clients' take. Each unit is timed alone, so both ends of
# these ports take the budgets below (times in the cycle by which the signal
# has left its unit) instead of the 500 ps port delay. A port that a unit
# does not have matches nothing.
set tbl_ready_by 1900
set tbl_offer_by 350
set tbl_take_by  450

set_output_delay [expr {$clk_period - $tbl_ready_by}] -clock clk \
  [get_ports -quiet tbl_req_ready_o*]
set_input_delay $tbl_ready_by -clock clk [get_ports -quiet tbl_req_ready_i*]
set_output_delay [expr {$clk_period - $tbl_offer_by}] -clock clk \
  [get_ports -quiet tbl_alloc_valid_o*]
set_input_delay $tbl_offer_by -clock clk [get_ports -quiet tbl_alloc_valid_i*]
set_output_delay [expr {$clk_period - $tbl_take_by}] -clock clk \
  [get_ports -quiet {join_alloc_take_o* agg_alloc_take_o*}]

# The offer is held in a job start cycle, so the phase start reaches
# tbl_alloc_valid. It leaves omq_cmd straight from ph_start_q and ph_mode_q,
# and both ends are given that budget.
set cmd_phase_by 150

set_output_delay [expr {$clk_period - $cmd_phase_by}] -clock clk \
  [get_ports -quiet {cmd_phase_start_o cmd_phase_mode_o*}]
if {[llength [get_ports -quiet tbl_alloc_valid_o*]] > 0} {
  set_input_delay $cmd_phase_by -clock clk [get_ports {cmd_phase_start_i cmd_phase_mode_i*}]
}
