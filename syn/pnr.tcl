# ============================================================================
# pnr.tcl : routed-part check
# ============================================================================

# Run on its own with PNR_PART set, it checks one routed part.

# ----------------------------------------------------------------------------
# Inputs
# ----------------------------------------------------------------------------

foreach name {PNR_PART PNR_RESULTS PNR_REPORTS PNR_LOGS PNR_SDC PNR_LIBS_WC PNR_LIBS_BC
              PNR_RCX_RULES PNR_TIME PNR_REPORT PNR_PATHS} {
  if {![info exists ::env($name)] || $::env($name) eq ""} {
    puts stderr "pnr.tcl: $name is not set"
    exit 1
  }
}

proc fail {message} {
  puts stderr "pnr.tcl: $::env(PNR_PART): $message"
  exit 1
}

proc read_text {path} {
  if {![file readable $path]} {
    fail "no file $path"
  }
  set file [open $path]
  set text [read $file]
  close $file
  return $text
}

set odb        $::env(PNR_RESULTS)/6_final.odb
set drc_report $::env(PNR_REPORTS)/5_route_drc.rpt
set grt_log    $::env(PNR_LOGS)/5_1_grt.log
set drt_log    $::env(PNR_LOGS)/5_2_route.log

# ----------------------------------------------------------------------------
# Run time and memory
# ----------------------------------------------------------------------------

# GNU time reports the largest single process of the flow
set time_text [read_text $::env(PNR_TIME)]
if {![regexp {Elapsed \(wall clock\) time \(h:mm:ss or m:ss\): ([0-9:.]+)} $time_text -> wall]} {
  fail "no wall time in $::env(PNR_TIME)"
}
if {![regexp {Maximum resident set size \(kbytes\): ([0-9]+)} $time_text -> peak_kb]} {
  fail "no peak memory in $::env(PNR_TIME)"
}
set seconds 0
foreach field [split $wall :] {
  set seconds [expr {$seconds * 60 + $field}]
}
set wall_min [expr {$seconds / 60.0}]

# ----------------------------------------------------------------------------
# Routing reports
# ----------------------------------------------------------------------------

# Global route: the overflow of the last congestion report
set grt_text [read_text $grt_log]
set grt_overflow ""
foreach {line overflow} [regexp -all -inline -line {^Total\s+\d+\s+\d+\s+[0-9.]+%\s+\d+\s*/\s*\d+\s*/\s*(\d+)\s*$} $grt_text] {
  set grt_overflow $overflow
}
if {$grt_overflow eq ""} {
  fail "no congestion total in $grt_log"
}

# Detailed route: the violation count after the last iteration, which the
# DRC report must repeat marker by marker
set drt_text [read_text $drt_log]
set drt_count ""
foreach {line count} [regexp -all -inline -line {Number of violations = (\d+)} $drt_text] {
  set drt_count $count
}
if {$drt_count eq ""} {
  fail "no violation count in $drt_log"
}
if {![regexp -line {Complete detail routing} $drt_text]} {
  fail "detailed route did not finish in $drt_log"
}
set drc_markers 0
if {[file exists $drc_report]} {
  set drc_markers [regexp -all -line {^\s*violation type:} [read_text $drc_report]]
} elseif {$drt_count != 0} {
  fail "no DRC report $drc_report for $drt_count violations"
}
if {$drc_markers != $drt_count} {
  fail "$drc_report has $drc_markers markers, the router log $drt_count"
}

# ----------------------------------------------------------------------------
# Design
# ----------------------------------------------------------------------------

if {![file readable $odb]} {
  fail "no routed database $odb"
}
define_corners WC BC
foreach corner {WC BC} {
  foreach lib $::env(PNR_LIBS_$corner) {
    read_liberty -corner $corner $lib
  }
}
read_db $odb
read_sdc $::env(PNR_SDC)
set_propagated_clock [all_clocks]

set block [ord::get_db_block]
set dbu [$block getDbUnitsPerMicron]
set core [$block getCoreArea]
set core_um2 [expr {double([$core dx]) * [$core dy] / $dbu / $dbu}]

# Cells as synthesis counts them, without fill, tap and decap cells
set cells 0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if {[$master getType] in {CORE_SPACER CORE_WELLTAP ENDCAP ENDCAP_PRE ENDCAP_POST}} {
    continue
  }
  if {[string match DECAP* [$master getName]] || [string match FILLER* [$master getName]]} {
    continue
  }
  incr cells
}

# A signal or clock net with two or more pins and no wire is unrouted
set unrouted 0
set unrouted_names {}
foreach net [$block getNets] {
  if {[$net getSigType] ni {SIGNAL CLOCK}} {
    continue
  }
  if {[llength [$net getITerms]] + [llength [$net getBTerms]] < 2} {
    continue
  }
  if {[$net getWire] eq "NULL"} {
    incr unrouted
    lappend unrouted_names [$net getName]
  }
}

# ----------------------------------------------------------------------------
# Timing with the routed parasitics
# ----------------------------------------------------------------------------

define_process_corner -ext_model_index 0 X
extract_parasitics -ext_model_file $::env(PNR_RCX_RULES)
set spef [file join [file dirname $::env(PNR_REPORT)] 6_check.spef]
write_spef $spef
read_spef $spef

# A corner without a timed path cannot pass
foreach corner {WC BC} {
  foreach {check flag} {setup -max hold -min} {
    set slack [sta::worst_slack -corner $corner $flag]
    if {$slack > 1e20} {
      fail "no $check path timed at $corner"
    }
    set worst($corner,$check) $slack
  }
}
set setup_failing [sta::endpoint_violation_count max]
set hold_failing [sta::endpoint_violation_count min]

set paths [open $::env(PNR_PATHS) w]
foreach corner {WC BC} {
  foreach {check delay} {setup max hold min} {
    puts $paths "$corner $check"
    foreach path_end [find_timing_paths -corner $corner -path_delay $delay \
                        -group_path_count 10 -endpoint_path_count 1 -sort_by_slack] {
      puts $paths [format "  %8.0f  %s -> %s" [get_property $path_end slack] \
                     [get_full_name [get_property $path_end startpoint]] \
                     [get_full_name [get_property $path_end endpoint]]]
    }
    puts $paths ""
  }
}
if {$unrouted > 0} {
  puts $paths "Unrouted nets"
  puts $paths "  [join [lrange $unrouted_names 0 99] "\n  "]"
}
close $paths

# ----------------------------------------------------------------------------
# Result
# ----------------------------------------------------------------------------

set faults {}
if {$unrouted > 0} {
  lappend faults "$unrouted unrouted nets"
}
if {$grt_overflow > 0} {
  lappend faults "global route overflow $grt_overflow"
}
if {$drt_count > 0} {
  lappend faults "$drt_count DRC violations"
}
foreach corner {WC BC} {
  foreach check {setup hold} {
    if {$worst($corner,$check) < 0} {
      lappend faults "$check at $corner"
    }
  }
}

set line [format "%-6s %8d %10.0f %8.1f %8.0f %8.0f %8.0f %8.0f %8.0f %5d %5d  %s" \
            $::env(PNR_PART) $cells $core_um2 $wall_min [expr {$peak_kb / 1024.0}] \
            $worst(WC,setup) $worst(WC,hold) $worst(BC,setup) $worst(BC,hold) \
            $drt_count $unrouted \
            [expr {[llength $faults] == 0 ? "passed" : "failed: [join $faults {, }]"}]]
set out [open $::env(PNR_REPORT) w]
puts $out $line
close $out
puts $line
puts "pnr.tcl: $setup_failing failing setup endpoints, $hold_failing failing hold endpoints"
exit [expr {[llength $faults] > 0}]
