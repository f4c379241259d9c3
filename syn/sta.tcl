# ============================================================================
# sta.tcl : pre-placement timing and cell report
# ============================================================================

# Inputs come from the environment
foreach name {SYNTH_NETLIST SYNTH_SDC SYNTH_LIBS_WC SYNTH_LIBS_BC SYNTH_DESIGN
              SYNTH_REPORT SYNTH_PATHS} {
  if {![info exists ::env($name)] || $::env($name) eq ""} {
    puts stderr "sta.tcl: $name is not set"
    exit 1
  }
}
set stitched [expr {[info exists ::env(SYNTH_STITCHED)] && $::env(SYNTH_STITCHED) eq "1"}]

# Setup and hold are timed at both corners. Standard cells come first, so
# that their picosecond unit is the SDC unit.
define_corners WC BC
foreach corner {WC BC} {
  foreach lib $::env(SYNTH_LIBS_$corner) {
    read_liberty -corner $corner $lib
  }
}

# ----------------------------------------------------------------------------
# Netlists
# ----------------------------------------------------------------------------

# The glue netlist keeps the parameters of the black-boxed units, which the
# OpenSTA reader rejects. They are removed in a copy next to the report.
# slang names each kept module after its instance, so a module defined in
# two netlists of a stitched run is a fault and fails the run.
set index 0
foreach netlist $::env(SYNTH_NETLIST) {
  set file [open $netlist]
  set text [read $file]
  close $file
  foreach {line module} [regexp -all -inline -line {^\s*module\s+(\S+)} $text] {
    if {[info exists defined($module)]} {
      puts stderr "sta.tcl: module $module is defined in $defined($module) and $netlist"
      exit 1
    }
    set defined($module) $netlist
  }
  if {[regsub -all {#\(\s*(?:\.\w+\([^()]*\),?\s*)*\)\s*} $text {} text] > 0} {
    set netlist [file join [file dirname $::env(SYNTH_REPORT)] sta_netlist_$index.v]
    set file [open $netlist w]
    puts -nonewline $file $text
    close $file
  }
  unset text
  read_verilog $netlist
  incr index
}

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

# A pin belongs to the owner of its cell, and a port of a unit to the unit
proc pin_owner {name} {
  global is_unit
  set path [split $name /]
  if {[llength $path] == 2 && [info exists is_unit([lindex $path 0])]} {
    return [lindex $path 0]
  }
  return [owner [join [lrange $path 0 end-1] /]]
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
    set is_unit([get_full_name $cell]) 1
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
  lappend endpoints([pin_owner [get_full_name $pin]]) $pin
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

proc worst_to {pins delay} {
  set ends [find_timing_paths -path_delay $delay -to $pins \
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

# Units a path passes, in order
proc path_units {path_end} {
  set passed {}
  foreach point [get_property $path_end points] {
    set unit [pin_owner [get_full_name [get_property $point pin]]]
    if {[lindex $passed end] ne $unit} {
      lappend passed $unit
    }
  }
  return $passed
}

proc path_line {rank path_end} {
  return [format "  %4d %8.0f %6d  %s -> %s" $rank [get_property $path_end slack] \
            [path_depth $path_end] \
            [get_full_name [get_property $path_end startpoint]] \
            [get_full_name [get_property $path_end endpoint]]]
}

# ----------------------------------------------------------------------------
# Timing
# ----------------------------------------------------------------------------

foreach corner {WC BC} {
  set setup($corner) [worst_slack -corner $corner -max]
  set hold($corner) [worst_slack -corner $corner -min]
}
set setup_tns [total_negative_slack -max]
set hold_tns [total_negative_slack -min]
set setup_failing [sta::endpoint_violation_count max]
set hold_failing [sta::endpoint_violation_count min]

# Hold failures at macro inputs, which the flow's hold repair meets with
# delay cells after clock-tree synthesis
set macro_hold_failing 0
foreach macro $macros {
  foreach pin [get_pins -of_objects $macro -filter "direction == input"] {
    set slack [get_property $pin slack_min]
    if {$slack ne "" && $slack < 0} {
      incr macro_hold_failing
    }
  }
}

# A path search frees the paths of the previous one, so each result is used
# before the next search
foreach unit $units {
  set unit_setup($unit) "-"
  set unit_hold($unit) "-"
  if {[info exists endpoints($unit)]} {
    set unit_setup($unit) [worst_to $endpoints($unit) max]
    set unit_hold($unit) [worst_to $endpoints($unit) min]
  }
}

set setup_lines {}
set rank 0
foreach path_end [find_timing_paths -path_delay max -group_path_count 20 \
                    -endpoint_path_count 1 -sort_by_slack] {
  lappend setup_lines [path_line [incr rank] $path_end]
}

set hold_lines {}
set rank 0
foreach path_end [find_timing_paths -path_delay min -group_path_count 20 \
                    -endpoint_path_count 1 -sort_by_slack] {
  lappend hold_lines [path_line [incr rank] $path_end]
}

# Outputs that an input reaches within the cycle, with the arrival time
set through_lines {}
set rank 0
foreach path_end [find_timing_paths -path_delay max -from [all_inputs -no_clocks] \
                    -to [all_outputs] -group_path_count 100 \
                    -endpoint_path_count 1 -sort_by_slack] {
  lappend through_lines [format "  %4d %8.0f %8.0f  %s -> %s" [incr rank] \
                           [get_property $path_end slack] \
                           [get_property [lindex [get_property $path_end points] end] arrival] \
                           [get_full_name [get_property $path_end startpoint]] \
                           [get_full_name [get_property $path_end endpoint]]]
}

# Worst setup path through the ports of the units for each order of units
# passed
set cross_lines {}
if {$stitched} {
  foreach unit [lrange $units 0 end-1] {
    set ports [get_pins -quiet $unit/*]
    if {[llength $ports] == 0} {
      continue
    }
    foreach path_end [find_timing_paths -path_delay max -through $ports \
                        -group_path_count 500 -endpoint_path_count 1 -sort_by_slack] {
      set passed [join [path_units $path_end] { > }]
      set slack [get_property $path_end slack]
      if {[info exists crossing($passed)] && [lindex $crossing($passed) 0] <= $slack} {
        continue
      }
      set crossing($passed) [list $slack [path_depth $path_end] \
                               [get_full_name [get_property $path_end startpoint]] \
                               [get_full_name [get_property $path_end endpoint]] $passed]
    }
  }
  set entries {}
  foreach passed [array names crossing] {
    lappend entries $crossing($passed)
  }
  set rank 0
  foreach entry [lrange [lsort -real -index 0 $entries] 0 29] {
    lassign $entry slack depth start end passed
    lappend cross_lines [format "  %4d %8.0f %6d  %s -> %s (%s)" [incr rank] $slack \
                           $depth $start $end $passed]
  }
}

# ----------------------------------------------------------------------------
# Report
# ----------------------------------------------------------------------------

set out [open $::env(SYNTH_REPORT) w]

puts $out "1 Summary"
puts $out ""
puts $out [format "  %-26s %s" "Design" $::env(SYNTH_DESIGN)]
puts $out [format "  %-26s %d" "Cells" [get_count all cells]]
puts $out [format "  %-26s %d" "Flops" [get_count all flop]]
puts $out [format "  %-26s %d" "Latches" [get_count all latch]]
puts $out [format "  %-26s %d" "Macros" [get_count all macro]]
puts $out [format "  %-26s %d" "Black boxes" $black_boxes]
puts $out [format "  %-26s %.0f ps" "Worst setup slack" [expr {min($setup(WC), $setup(BC))}]]
puts $out [format "  %-26s %.0f ps" "Total negative slack" $setup_tns]
puts $out [format "  %-26s %d" "Failing endpoints" $setup_failing]
puts $out [format "  %-26s %.0f ps" "Worst hold slack" [expr {min($hold(WC), $hold(BC))}]]
puts $out [format "  %-26s %.0f ps" "Total negative hold slack" $hold_tns]
puts $out [format "  %-26s %d" "Failing hold endpoints" $hold_failing]
puts $out [format "  %-26s %d" "Of them at macro inputs" $macro_hold_failing]
puts $out [format "  %-26s %.0f ps" "Setup slack at WC" $setup(WC)]
puts $out [format "  %-26s %.0f ps" "Setup slack at BC" $setup(BC)]
puts $out [format "  %-26s %.0f ps" "Hold slack at WC" $hold(WC)]
puts $out [format "  %-26s %.0f ps" "Hold slack at BC" $hold(BC)]
puts $out ""

puts $out "2 Units"
puts $out ""
puts $out [format "  %-18s %10s %9s %7s %12s %12s" Instance Cells Flops Macros \
             "Setup (ps)" "Hold (ps)"]
foreach unit $units {
  puts $out [format "  %-18s %10d %9d %7d %12s %12s" $unit [get_count $unit cells] \
               [get_count $unit flop] [get_count $unit macro] $unit_setup($unit) \
               $unit_hold($unit)]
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

set heading [format "  %4s %8s %6s  %s" "" "Slack" Depth "Start point -> end point"]
foreach {title lines} [list "4 Worst paths" $setup_lines "5 Hold paths" $hold_lines] {
  puts $out $title
  puts $out ""
  puts $out $heading
  puts $out [join $lines \n]
  puts $out ""
}

puts $out "6 Feed-through ports"
puts $out ""
puts $out [format "  %4s %8s %8s  %s" "" "Slack" Arrival "Input -> output"]
puts $out [join $through_lines \n]
puts $out ""

if {$stitched} {
  puts $out "7 Paths across units"
  puts $out ""
  puts $out "$heading (units passed)"
  puts $out [join $cross_lines \n]
  puts $out ""
}
close $out

# Full paths for reading
report_checks -path_delay max -group_path_count 20 -endpoint_path_count 1 \
  -fields {fanout cap slew} -digits 0 > $::env(SYNTH_PATHS)
report_checks -path_delay min -group_path_count 10 -endpoint_path_count 1 \
  -fields {fanout cap slew} -digits 0 >> $::env(SYNTH_PATHS)
check_setup -verbose >> $::env(SYNTH_PATHS)
