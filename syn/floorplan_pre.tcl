# ============================================================================
# floorplan_pre.tcl : keep the hold buffers of omq_dly
# ============================================================================

# The HB cells are placed by hand in front of every macro input. Without
# dont_touch, buffer removal and setup repair in the flow would take them
# out again, so the macro inputs would fail hold before CTS.
set hold_cells [get_cells -hierarchical -filter "ref_name =~ HB*_ASAP7_75t_*"]
set_dont_touch $hold_cells
puts "Hold buffers kept: [llength $hold_cells]"
