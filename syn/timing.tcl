source $::env(SCRIPTS_DIR)/load.tcl
load_design 1_synth.odb 1_synth.sdc

# the output load that syn/constraint.sdc leaves to the checks, for setup only
set_load -max 4 [all_outputs]

# Recovery and removal are timed only after buffering below, because synthesis leaves the
# synchronized reset on one flop output with thousands of loads.
set sta_recovery_removal_checks_enabled 0

proc require {condition section} {
  if {!$condition} {
    puts "error: no $section in the synthesized design"
    exit 1
  }
}

# path objects give slack in seconds, the reports in picoseconds
proc ps {seconds} {
  return [format "%.1f" [expr {$seconds * 1e12}]]
}

# cells, flops and macros
set block [ord::get_db_block]
set dbu [[ord::get_db_tech] getDbUnitsPerMicron]
set cells 0
set flops 0
set cell_area 0.0
set macro_area 0.0
set macros [dict create]
set registers [dict create]
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  set area [expr {double([$master getWidth]) * [$master getHeight] / $dbu / $dbu}]
  if {[$master isBlock]} {
    dict incr macros [$master getName]
    set macro_area [expr {$macro_area + $area}]
  } else {
    incr cells
    set cell_area [expr {$cell_area + $area}]
    if {[$master isSequential]} {
      incr flops
      set name [regsub {\$_[A-Z0-9_]+_$} [$inst getName] {}]
      dict incr registers [regsub {(\\?\[[0-9]+\\?\])+$} $name {}]
    }
  }
}
require [expr {$cells > 0}] "standard cells"
require [expr {$flops > 0}] "flops"

# a register off the clock would drop out of every report below
set unclocked [expr {[llength [all_registers -cells]] - [llength [all_registers -cells -clock clk]]}]
if {$unclocked != 0} {
  puts "error: $unclocked registers are not clocked by clk"
  exit 1
}

puts "standard cells: $cells"
puts "flops: $flops"
if {[dict size $macros] == 0} {
  puts "macros: none"
}
dict for {name count} $macros {
  puts "macro $name: $count"
}

# Arrays over the flow's SYNTH_MEMORY_MAX_BITS belong in macros, and a register array is counted
# here by its name with the bit and word indices dropped.
set largest [lrange [lsort -stride 2 -index 1 -integer -decreasing $registers] 0 19]
puts "largest register arrays:"
foreach {name bits} $largest {
  puts [format "  %6d %s" $bits $name]
}
# a config may name arrays that must stay in flops, with its reason there
set flop_arrays {}
if {[info exists ::env(SCH_FLOP_ARRAYS)]} {
  set flop_arrays $::env(SCH_FLOP_ARRAYS)
}
foreach {name bits} $largest {
  if {$bits > 4096 && [lsearch -exact $flop_arrays $name] < 0} {
    puts "error: $name holds $bits bits in flops"
    exit 1
  }
}
puts [format "standard cell area: %.1f um^2" $cell_area]
puts [format "macro area: %.1f um^2" $macro_area]
report_design_area

# setup at the slow corner
set wns [worst_slack -max]
require [expr {$wns ne "" && $wns ne "INF"}] "timed path"
puts [format "worst slack: %.1f ps" $wns]
puts [format "total negative slack: %.1f ps" [total_negative_slack -max]]
report_checks -path_delay max -corner WC -group_path_count 20 -endpoint_path_count 1 \
  -format summary -digits 1
report_checks -path_delay max -corner WC -fields {fanout} -digits 1

# worst path ending in each module, with link and pipeline indices folded
proc module_of {pin_name} {
  set parts [split $pin_name /]
  if {[llength $parts] <= 2} {
    return "(top)"
  }
  return [regsub -all {\[[0-9]+\]} [join [lrange $parts 0 end-2] /] {}]
}

# Nets are not buffered before placement, so the largest fanout on each path is shown with it,
# and the drivers of nets above the limit are returned.
proc report_modules {title fanout_limit} {
  set path_ends [find_timing_paths -path_delay max -corner WC -group_path_count 1000000 \
                   -endpoint_path_count 1 -sort_by_slack]
  require [expr {[llength $path_ends] > 0}] "timed endpoint"

  set worst [dict create]
  foreach path_end $path_ends {
    set module [module_of [get_full_name [[$path_end vertex] pin]]]
    if {![dict exists $worst $module]} {
      dict set worst $module $path_end
    }
  }

  set wide_drivers {}
  puts $title
  puts [format "%-44s %-44s %-44s %9s %5s %6s" module start end slack depth fanout]
  foreach module [lsort [dict keys $worst]] {
    set path_end [dict get $worst $module]
    set path [$path_end path]
    set start_pin [[$path start_path] pin]
    set depth 0
    set fanout 0
    foreach pin [$path pins] {
      if {[get_property $pin direction] ne "output"} {
        continue
      }
      if {$pin ne $start_pin} {
        incr depth
      }
      set net [get_nets -quiet -of_objects $pin]
      if {$net ne "" && $net ne "NULL"} {
        set loads [llength [get_pins -of_objects $net -filter "direction == input"]]
        set fanout [expr {max($fanout, $loads)}]
        if {$loads > $fanout_limit} {
          lappend wide_drivers $pin
        }
      }
    }
    puts [format "%-44s %-44s %-44s %9s %5d %6d" $module [get_full_name $start_pin] \
            [get_full_name [[$path_end vertex] pin]] [ps [$path_end slack]] $depth $fanout]
  }
  return [lsort -unique $wide_drivers]
}

set fanout_limit 64
report_modules "worst path of each module, unbuffered" $fanout_limit

# Synthesis leaves high-fanout nets on a single gate, such as the crossing tick with about 170 loads
# on one inverter. The flow puts buffer trees on them after placement, so repair_design does the
# same here before the timing that decides, and both results are reported. Without placement it
# builds the trees only with -pre_placement, and otherwise finds the violations and inserts no
# buffer. The ports are buffered first, as in global placement, because a net driven by a port is
# not repaired. The reset of a unit built alone reaches about 400 clear pins from its port.
set_max_fanout 24 [current_design]
buffer_ports
repair_design -pre_placement
set buffered_wns [worst_slack -max]
puts [format "worst slack after buffering: %.1f ps" $buffered_wns]
puts [format "total negative slack after buffering: %.1f ps" [total_negative_slack -max]]
report_modules "worst path of each module, buffered" $fanout_limit

# release of the reset on the buffered net, at the slow corner for recovery and the fast for removal
set sta_recovery_removal_checks_enabled 1
set async_pins [all_registers -async_pins]
set reset_failed 0
if {[llength $async_pins] == 0} {
  puts "reset release: no flop with an asynchronous clear"
} else {
  foreach {check delay corner} {recovery max WC removal min BC} {
    set path_ends [find_timing_paths -to $async_pins -path_delay $delay -corner $corner \
                     -group_path_count 1 -endpoint_path_count 1]
    require [expr {[llength $path_ends] > 0}] "timed $check check"
    set slack [get_property [lindex $path_ends 0] slack]
    puts [format "worst %s slack: %.1f ps" $check $slack]
    if {$slack < 0} {
      set reset_failed 1
    }
    report_checks -to $async_pins -path_delay $delay -corner $corner -fields {fanout} -digits 1
  }
}

if {$buffered_wns < 0} {
  puts "setup fails at the slow corner"
  exit 1
}
if {$reset_failed} {
  puts "reset release fails"
  exit 1
}
