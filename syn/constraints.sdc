# ============================================================================
# constraints.sdc : omq_top timing constraints, ASAP7
# ============================================================================

# Times are in picoseconds and loads in femtofarads. The flow's synthesis
# takes the clock period from the first line that sets clk_period.
set clk_period 2500
set clk_port   clk

create_clock -name clk -period $clk_period [get_ports $clk_port]

# ----------------------------------------------------------------------------
# Clock
# ----------------------------------------------------------------------------

# The clock is ideal until clock-tree synthesis. Setup keeps 20 ps of jitter
# and 60 ps of skew for the tree not yet built. Hold keeps 10 ps, because
# jitter does not act within one edge and the skew of the real tree is
# timed once the clock is propagated.
set setup_uncertainty 80
set hold_uncertainty  10

set_clock_uncertainty -setup $setup_uncertainty [get_clocks clk]
set_clock_uncertainty -hold  $hold_uncertainty  [get_clocks clk]

# ----------------------------------------------------------------------------
# Inputs and outputs
# ----------------------------------------------------------------------------

# The AXI4, AXI4-Lite and Q-channel ports connect to a register slice of the
# interconnect on the same clock. Its flop is taken as DFFHQNx1, with the
# clock to output, setup and hold of that cell at the slow (max) and fast
# (min) corners, rounded to the safe side of each check. Wiring between the
# block edge and the slice may be anything from abutment to 400 ps.
set slice_clk_q_max 70
set slice_clk_q_min 30
set slice_setup     30
set slice_hold      10
set wire_max        400
set wire_min        0

set in_max  [expr {$slice_clk_q_max + $wire_max}]
set in_min  [expr {$slice_clk_q_min + $wire_min}]
set out_max [expr {$wire_max + $slice_setup}]
set out_min [expr {$wire_min - $slice_hold}]

set async_inputs {}
set data_inputs  {}
foreach port [all_inputs -no_clocks] {
  if {[get_name $port] in {rst_n qreqn}} {
    lappend async_inputs $port
  } else {
    lappend data_inputs $port
  }
}

set_input_delay  -max $in_max  -clock clk $data_inputs
set_input_delay  -min $in_min  -clock clk $data_inputs
set_output_delay -max $out_max -clock clk [all_outputs]
set_output_delay -min $out_min -clock clk [all_outputs]

# Slew of the slice's output driver at the slow corner, and load of the
# first repeater of the route with its wire
set_input_transition 25 $data_inputs
set_load 4 [all_outputs]

# rst_n and qreqn are synchronized inside the block. The reset network is
# unbuffered before placement, so it is left to timing after CTS.
if {[llength $async_inputs] > 0} {
  set_false_path -from $async_inputs
}

# ----------------------------------------------------------------------------
# Unit feed-through ports
# ----------------------------------------------------------------------------

# Each unit is also synthesized and timed alone, with every port taken as a
# block port. A unit output that depends on a unit input within the cycle
# instead gets a time by which it must have left its driver, and the
# receiver's input arrives at that same time, or 50 ps later where the glue
# ORs the outputs of several units. Only the max delay is replaced, and the
# driver's output delay leaves out the clock uncertainty, which the
# receiver's flop takes once for the whole path. A port that a unit does
# not have matches nothing. The block run has none of these ports.
proc leave_by {by outputs {inputs {}}} {
  global clk_period setup_uncertainty
  set out [get_ports -quiet -filter "direction == output" $outputs]
  if {[llength $out] > 0} {
    set_output_delay -max [expr {$clk_period - $by - $setup_uncertainty}] -clock clk $out
  }
  set in [get_ports -quiet -filter "direction == input" $inputs]
  if {[llength $in] > 0} {
    set_input_delay -max $by -clock clk $in
  }
}

# Table ready and allocator offer. tbl_req_ready is combinational from the
# requests, and tbl_alloc_valid returns as the clients' take.
leave_by 1900 tbl_req_ready_o* tbl_req_ready_i*
leave_by 350  tbl_alloc_valid_o* tbl_alloc_valid_i*
leave_by 450  {join_alloc_take_o* agg_alloc_take_o*}
leave_by 500  {} tbl_alloc_take_i*

# Parked walk. The walk's priority encoder is behind its offer, and the
# offer returns as the park take of omq_join and omq_agg, which clears the
# head bit and the walk count in omq_tbl.
leave_by 550  {tbl_park_valid_o tbl_park_entry_o*} {tbl_park_valid_i tbl_park_entry_i*}
leave_by 900  {join_park_take_o agg_park_take_o}
leave_by 950  {} tbl_park_take_i

# The phase signals leave omq_cmd straight from ph_start_q, ph_mode_q,
# ph_drain_q and ph_flush_q. The offer is held in a job start cycle, so the
# phase start reaches tbl_alloc_valid, and the flush reaches every take.
# The other outputs that the flush gates (rd_bat_ready, lk_valid,
# prt_key_ready and more) leave their units before the input delay of their
# receivers, so they need no budget of their own.
leave_by 200  {cmd_phase_start_o cmd_phase_mode_o* cmd_phase_drain_o cmd_phase_flush_o} \
              {cmd_phase_start_i cmd_phase_mode_i* cmd_phase_drain_i cmd_phase_flush_i}

# Selected-batch ready. Each sink's ready is combinational from the batch,
# and in omq_flt it pops the batch buffer and the omq_like output FIFO.
leave_by 1300 {srt_sel_ready_o hsh_sel_ready_o flt_sel_ready_o}
leave_by 1350 {} flt_sel_ready_i
leave_by 1700 lk_ready_o lk_ready_i

# Unit status into omq_cmd through the AND-OR of omq_pwr. Every unit's
# done, ack and error leave from flops.
leave_by 600  {pwr_done_o* pwr_ack_o* pwr_err_o*}
if {[current_design] eq "omq_cmd"} {
  leave_by 600 {} {unit_done_i* unit_ack_i* unit_err_i*}
}
