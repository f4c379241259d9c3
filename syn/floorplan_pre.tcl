# ============================================================================
# floorplan_pre.tcl : keep the hand-placed buffer cells
# ============================================================================

# The HB cells of omq_dly sit in front of every macro input, and the buffer
# cells of omq_buf keep the allocator takes apart from the high-fanout nets
# they share. Without dont_touch, buffer removal and setup repair in the flow
# would take them out again.
set hold_cells [get_cells -quiet -hierarchical -filter "ref_name =~ HB*_ASAP7_75t_*" *]
set keep_cells [get_cells -quiet -hierarchical -filter "name =~ *u_keep" *]
if {[llength $hold_cells] > 0} {
  set_dont_touch $hold_cells
}
if {[llength $keep_cells] > 0} {
  set_dont_touch $keep_cells
}
puts "Hold buffers kept: [llength $hold_cells], split buffers kept: [llength $keep_cells]"
