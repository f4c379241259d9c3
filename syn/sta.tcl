# ============================================================================
# sta.tcl : pre-placement timing and cell report
# ============================================================================

# Inputs come from the environment
foreach name {SYNTH_NETLIST SYNTH_SDC SYNTH_LIBS SYNTH_DESIGN SYNTH_REPORT SYNTH_PATHS} {
  if {![info exists ::env($name)] || $::env($name) eq ""} {
    puts stderr "sta.tcl: $name is not set"
    exit 1
  }
}

# Standard cells come first, so that their picosecond unit is the SDC unit
foreach lib $::env(SYNTH_LIBS) {
  read_liberty $lib
}

# The glue netlist keeps the parameters of the black-boxed units, which the
# OpenSTA reader rejects. They are removed in a copy next to the report.
set netlist $::env(SYNTH_NETLIST)
set file [open $netlist]
set text [read $file]
close $file
if {[regsub -all {#\(\s*(?:\.\w+\([^()]*\),?\s*)*\)\s*} $text {} text] > 0} {
  set netlist [file join [file dirname $::env(SYNTH_REPORT)] sta_netlist.v]
  set file [open $netlist w]
  puts -nonewline $file $text
  close $file
}
unset text

read_verilog $netlist
link_design $::env(SYNTH_DESIGN)
read_sdc $::env(SYNTH_SDC)

# Data checks only. Reset recovery and removal wait for a buffered reset tree.
set sta_recovery_removal_checks_enabled 0
set sta_gated_clock_checks_enabled 0

# ----------------------------------------------------------------------------
# Cell counts
# ----------------------------------------------------------------------------

proc cell_kind {ref} {
  if {[string match fake* $ref]} {
    return macro
  }
  if {[string match *DFF* $ref]} {
    return flop
  }
  if {[string match DHL* $ref] || [string match DLL* $ref]} {
    return latch
  }
  return logic
}

proc count {key kind} {
  global counts
  foreach field [list cells $kind] {
    if {[info exists counts($key,$field)]} {
      incr counts($key,$field)
    } else {
      set counts($key,$field) 1
    }
  }
}

proc get_count {key field} {
  global counts
  if {[info exists counts($key,$field)]} {
    return $counts($key,$field)
  }
  return 0
}

# Units are the hierarchical instances under the top, and blocks are the
# modules kept one level below a unit. Cells and endpoints outside every
# unit belong to the row named top.
proc owner {name} {
  set path [split $name /]
  if {[llength $path] > 1} {
    return [lindex $path 0]
  }
  return top
}

# Modules without a definition are linked as black boxes, which are counted
# apart from the cells. Only the glue run is expected to have them.
set units {}
set blocks {}
set macros {}
set black_boxes 0
foreach cell [get_cells *] {
  if {[get_property $cell is_hierarchical]} {
    lappend units [get_full_name $cell]
  }
}
lappend units top

foreach cell [get_cells -hierarchical *] {
  if {[get_property $cell is_hierarchical]} {
    continue
  }
  if {[get_property $cell liberty_cell] eq "NULL"} {
    incr black_boxes
    continue
  }
  set name [get_full_name $cell]
  set kind [cell_kind [get_property $cell ref_name]]
  if {$kind eq "macro"} {
    lappend macros $cell
  }
  set path [split $name /]
  count all $kind
  count [owner $name] $kind
  if {[llength $path] > 2} {
    set block [join [lrange $path 0 1] /]
    if {![info exists block_seen($block)]} {
      set block_seen($block) 1
      lappend blocks $block
    }
    count $block $kind
  }
}

# ----------------------------------------------------------------------------
# Endpoints by unit
# ----------------------------------------------------------------------------

foreach pin [all_registers -data_pins] {
  lappend endpoints([owner [get_full_name $pin]]) $pin
}
foreach port [all_outputs] {
  lappend endpoints(top) $port
}

# Macro inputs are checked against the macro clock
foreach macro $macros {
  set unit [owner [get_full_name $macro]]
  foreach pin [get_pins -of_objects $macro -filter "direction == input"] {
    if {![get_property $pin is_clock]} {
      lappend endpoints($unit) $pin
    }
  }
}

proc worst_to {pins} {
  set ends [find_timing_paths -path_delay max -to $pins \
              -group_path_count 1 -endpoint_path_count 1]
  if {[llength $ends] == 0} {
    return "-"
  }
  return [format "%.0f" [get_property [lindex $ends 0] slack]]
}

# Logic depth counts the cell outputs on the path after the start point
proc path_depth {path_end} {
  set depth 0
  set first 1
  foreach point [get_property $path_end points] {
    set pin [get_property $point pin]
    if {[string first / [get_full_name $pin]] >= 0 &&
        [get_property $pin direction] eq "output" && !$first} {
      incr depth
    }
    set first 0
  }
  return $depth
}

# ----------------------------------------------------------------------------
# Report
# ----------------------------------------------------------------------------

set worst [worst_slack -max]
set tns [total_negative_slack -max]
set failing [sta::endpoint_violation_count max]

# A path search frees the paths of the previous one, so each result is used
# before the next search
foreach unit $units {
  set unit_slack($unit) "-"
  if {[info exists endpoints($unit)]} {
    set unit_slack($unit) [worst_to $endpoints($unit)]
  }
}

set out [open $::env(SYNTH_REPORT) w]

puts $out "1 Summary"
puts $out ""
puts $out [format "  %-26s %s" "Design" $::env(SYNTH_DESIGN)]
puts $out [format "  %-26s %d" "Cells" [get_count all cells]]
puts $out [format "  %-26s %d" "Flops" [get_count all flop]]
puts $out [format "  %-26s %d" "Latches" [get_count all latch]]
puts $out [format "  %-26s %d" "Macros" [get_count all macro]]
puts $out [format "  %-26s %d" "Black boxes" $black_boxes]
puts $out [format "  %-26s %.0f ps" "Worst setup slack" $worst]
puts $out [format "  %-26s %.0f ps" "Total negative slack" $tns]
puts $out [format "  %-26s %d" "Failing endpoints" $failing]
puts $out ""

puts $out "2 Units"
puts $out ""
puts $out [format "  %-18s %10s %9s %7s %12s" Instance Cells Flops Macros "Slack (ps)"]
foreach unit $units {
  puts $out [format "  %-18s %10d %9d %7d %12s" $unit [get_count $unit cells] \
               [get_count $unit flop] [get_count $unit macro] $unit_slack($unit)]
}
puts $out ""

puts $out "3 Kept blocks"
puts $out ""
puts $out [format "  %-44s %10s %9s %7s" Instance Cells Flops Macros]
foreach block [lsort $blocks] {
  puts $out [format "  %-44s %10d %9d %7d" $block [get_count $block cells] \
               [get_count $block flop] [get_count $block macro]]
}
puts $out ""

puts $out "4 Worst paths"
puts $out ""
puts $out [format "  %4s %8s %6s  %s" "" "Slack" Depth "Start point -> end point"]
set rank 0
foreach path_end [find_timing_paths -path_delay max -group_path_count 20 \
                    -endpoint_path_count 1 -sort_by_slack] {
  incr rank
  puts $out [format "  %4d %8.0f %6d  %s -> %s" $rank [get_property $path_end slack] \
               [path_depth $path_end] \
               [get_full_name [get_property $path_end startpoint]] \
               [get_full_name [get_property $path_end endpoint]]]
}
close $out

# Full paths for reading
report_checks -path_delay max -group_path_count 20 -endpoint_path_count 1 \
  -fields {fanout cap slew} -digits 0 > $::env(SYNTH_PATHS)
check_setup -verbose >> $::env(SYNTH_PATHS)
