source $::env(SCRIPTS_DIR)/load.tcl
load_design 6_final.odb 6_final.sdc

set failures {}

proc fail {message} {
  global failures
  lappend failures $message
  puts "FAIL $message"
}

proc read_text {path} {
  if {![file readable $path]} {
    fail "missing $path"
    return ""
  }
  set channel [open $path r]
  set text [read $channel]
  close $channel
  return $text
}

# the last match of a pattern in a report, or a failure when the section is absent
proc last_match {text pattern what} {
  set matches [regexp -all -inline -line -- $pattern $text]
  if {[llength $matches] == 0} {
    fail "no $what found"
    return ""
  }
  return [lindex $matches end]
}

set reports $::env(REPORTS_DIR)
set logs $::env(LOG_DIR)

# parasitics of the routed design
set spef $::env(RESULTS_DIR)/6_final.spef
if {[file readable $spef]} {
  read_spef $spef
} else {
  fail "missing $spef"
}
set_propagated_clock [all_clocks]

# the output load that syn/constraint.sdc leaves to the checks, for setup only
set_load -max 4 [all_outputs]

# area and cells
set block [ord::get_db_block]
set dbu [[ord::get_db_tech] getDbUnitsPerMicron]
set die [$block getDieArea]
set die_w [expr {double([$die dx]) / $dbu}]
set die_h [expr {double([$die dy]) / $dbu}]
set core [$block getCoreArea]
set core_area [expr {double([$core dx]) * [$core dy] / $dbu / $dbu}]
set cells 0
set cell_area 0.0
set macro_area 0.0
set macros [dict create]
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  set area [expr {double([$master getWidth]) * [$master getHeight] / $dbu / $dbu}]
  if {[$master isBlock]} {
    dict incr macros [$master getName]
    set macro_area [expr {$macro_area + $area}]
  } elseif {![$master isFiller] && [$master getType] ne "CORE_WELLTAP"} {
    incr cells
    set cell_area [expr {$cell_area + $area}]
  }
}
if {$cells == 0} {
  fail "no standard cells in the final design"
}
set utilization [expr {100.0 * ($cell_area + $macro_area) / $core_area}]

# Signal nets with two or more pins must carry a routed wire.
set nets 0
set unrouted 0
foreach net [$block getNets] {
  if {[$net getSigType] in {POWER GROUND}} {
    continue
  }
  if {[llength [$net getITerms]] + [llength [$net getBTerms]] < 2} {
    continue
  }
  incr nets
  if {[$net getWire] eq "NULL"} {
    incr unrouted
    if {$unrouted <= 10} {
      puts "unrouted net [$net getName]"
    }
  }
}
if {$nets == 0} {
  fail "no signal nets in the final design"
}
if {$unrouted > 0} {
  fail "$unrouted of $nets nets unrouted"
}

# router drc
set drc_text [read_text $reports/5_route_drc.rpt]
set drc_markers [regexp -all -line -- {^\s*violation type:} $drc_text]
set route_log [read_text $logs/5_2_route.log]
set drc_line [last_match $route_log {Number of violations = \d+} "violation count in 5_2_route.log"]
if {$drc_line ne ""} {
  regexp {= (\d+)} $drc_line -> drc_count
  if {$drc_count != 0 || $drc_markers != 0} {
    fail "$drc_count router DRC violations ($drc_markers in 5_route_drc.rpt)"
  }
} else {
  set drc_count "?"
}

# global route overflow
set grt_log [read_text $logs/5_1_grt.log]
set overflow_line [last_match $grt_log {^Total\s+\d+\s+\d+\s+\S+\s+\d+\s+/\s+\d+\s+/\s+\d+} \
  "congestion total in 5_1_grt.log"]
if {$overflow_line ne ""} {
  regexp {\d+\s+/\s+\d+\s+/\s+(\d+)\s*$} $overflow_line -> grt_overflow
  if {$grt_overflow != 0} {
    fail "global route overflow $grt_overflow"
  }
} else {
  set grt_overflow "?"
}

# the flow's own final report must hold its timing sections
set finish_text [read_text $reports/6_finish.rpt]
foreach section {"report_tns" "report_wns" "setup_violation_count" "hold_violation_count"} {
  if {$finish_text ne "" && [string first $section $finish_text] < 0} {
    fail "no $section section in 6_finish.rpt"
  }
}

# timing at every corner
set corners $::env(CORNERS)
foreach corner {WC BC} {
  if {$corner ni $corners} {
    fail "corner $corner not defined"
  }
}
set timing {}
foreach corner $corners {
  set setup_ws [sta::worst_slack -corner $corner -max]
  set setup_tns [sta::total_negative_slack -corner $corner -max]
  set hold_ws [sta::worst_slack -corner $corner -min]
  set hold_tns [sta::total_negative_slack -corner $corner -min]
  lappend timing [list $corner $setup_ws $setup_tns $hold_ws $hold_tns]
  if {$setup_ws < 0} {
    fail "setup slack [format %.1f $setup_ws] ps at $corner"
  }
  if {$hold_ws < 0} {
    fail "hold slack [format %.1f $hold_ws] ps at $corner"
  }
}

# release of the reset, which every flop with an asynchronous clear must have timed
set sta_recovery_removal_checks_enabled 1
set async_pins [all_registers -async_pins]
set reset_timing {}
if {[llength $async_pins] > 0} {
  foreach {check delay corner} {recovery max WC recovery max BC removal min WC removal min BC} {
    set path_ends [find_timing_paths -to $async_pins -path_delay $delay -corner $corner \
                     -group_path_count 1 -endpoint_path_count 1]
    if {[llength $path_ends] == 0} {
      fail "no timed $check check at $corner"
      continue
    }
    set slack [get_property [lindex $path_ends 0] slack]
    lappend reset_timing [list $check $corner $slack]
    if {$slack < 0} {
      fail "$check slack [format %.1f $slack] ps at $corner"
    }
  }
}

# summary
puts ""
puts [format "die            %.2f x %.2f um (%.0f um2)" $die_w $die_h [expr {$die_w * $die_h}]]
puts [format "core           %.0f um2" $core_area]
puts [format "cells          %d standard cells, %.0f um2" $cells $cell_area]
dict for {name count} $macros {
  puts [format "macro          %d x %s" $count $name]
}
puts [format "macro area     %.0f um2" $macro_area]
puts [format "utilization    %.1f %%" $utilization]
puts [format "routed nets    %d of %d" [expr {$nets - $unrouted}] $nets]
puts "router drc     $drc_count"
puts "grt overflow   $grt_overflow"
foreach row $timing {
  lassign $row corner setup_ws setup_tns hold_ws hold_tns
  puts [format "%-3s setup wns  %.1f ps, tns %.1f ps, hold wns %.1f ps, tns %.1f ps" $corner \
    [expr {min($setup_ws, 0.0)}] $setup_tns [expr {min($hold_ws, 0.0)}] $hold_tns]
  puts [format "%-3s worst      setup slack %.1f ps, hold slack %.1f ps" $corner $setup_ws $hold_ws]
}

if {[llength $async_pins] == 0} {
  puts "reset release  no flop with an asynchronous clear"
}
foreach row $reset_timing {
  lassign $row check corner slack
  puts [format "%-3s worst      %s slack %.1f ps" $corner $check $slack]
}

if {[llength $failures] > 0} {
  puts "check_pnr: [llength $failures] failures"
  exit 1
}
puts "check_pnr: pass"
exit 0
