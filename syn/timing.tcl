source $::env(SCRIPTS_DIR)/load.tcl
load_design 1_synth.odb 1_synth.sdc

# Recovery and removal checks are off, because the reset net is not buffered before placement.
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
    }
  }
}
require [expr {$cells > 0}] "standard cells"
require [expr {$flops > 0}] "flops"

puts "standard cells: $cells"
puts "flops: $flops"
if {[dict size $macros] == 0} {
  puts "macros: none"
}
dict for {name count} $macros {
  puts "macro $name: $count"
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

set path_ends [find_timing_paths -path_delay max -corner WC -group_path_count 1000000 \
                 -endpoint_path_count 1 -sort_by_slack]
require [expr {[llength $path_ends] > 0}] "timed endpoint"

set worst [dict create]
foreach path_end $path_ends {
  set end_pin [get_full_name [[$path_end vertex] pin]]
  set module [module_of $end_pin]
  if {![dict exists $worst $module]} {
    dict set worst $module $path_end
  }
}

puts "worst path of each module"
puts [format "%-44s %-44s %-44s %9s %5s" module start end slack depth]
foreach module [lsort [dict keys $worst]] {
  set path_end [dict get $worst $module]
  set path [$path_end path]
  set start_pin [[$path start_path] pin]
  set depth 0
  foreach pin [$path pins] {
    if {[get_property $pin direction] eq "output" && $pin ne $start_pin} {
      incr depth
    }
  }
  puts [format "%-44s %-44s %-44s %9s %5d" $module [get_full_name $start_pin] \
          [get_full_name [[$path_end vertex] pin]] [ps [$path_end slack]] $depth]
}

if {$wns < 0} {
  puts "setup fails at the slow corner"
  exit 1
}
