# Unit layout summary

set summary_file $::env(REPORTS_DIR)/6_summary.rpt
set summary [open $summary_file w]
set path_limit 20

# Worst slack and failing paths per corner
foreach corner $::env(CORNERS) {
  foreach {check delay} {setup max hold min} {
    set worst [worst_slack -$delay -corner $corner]
    puts $summary [format "slack %s %s %.3f" $corner $check $worst]
    set paths [find_timing_paths -path_delay $delay -corner $corner \
      -group_path_count $path_limit -endpoint_path_count 1 -slack_max 0 -sort_by_slack]
    foreach path $paths {
      set start [get_full_name [get_property $path startpoint]]
      set end [get_full_name [get_property $path endpoint]]
      set slack [get_property $path slack]
      puts $summary [format "path %s %s %.3f %s %s" $corner $check $slack $start $end]
    }
  }
}

# Reset release at the asynchronous pins of the registers
# A path to such a pin is checked for recovery at the late delay and for
# removal at the early one. A unit without any is written without these
# lines, which the summary takes as a missing report.
set reset_pins [all_registers -async_pins]
foreach corner $::env(CORNERS) {
  foreach {check delay} {recovery max removal min} {
    set worst [find_timing_paths -path_delay $delay -corner $corner -to $reset_pins \
      -group_path_count 1 -endpoint_path_count 1 -sort_by_slack]
    if {[llength $worst] == 0} {
      continue
    }
    puts $summary [format "slack %s %s %.3f" $corner $check [get_property [lindex $worst 0] slack]]
    set paths [find_timing_paths -path_delay $delay -corner $corner -to $reset_pins \
      -group_path_count $path_limit -endpoint_path_count 1 -slack_max 0 -sort_by_slack]
    foreach path $paths {
      set start [get_full_name [get_property $path startpoint]]
      set end [get_full_name [get_property $path endpoint]]
      set slack [get_property $path slack]
      puts $summary [format "path %s %s %.3f %s %s" $corner $check $slack $start $end]
    }
  }
}

# List timed paths from an input port to an output port
set ports_in [all_inputs -no_clocks]
set ports_out [all_outputs]
set corner [lindex $::env(CORNERS) 0]
set feedthroughs [find_timing_paths -path_delay max -corner $corner -from $ports_in \
  -to $ports_out -group_path_count 10000 -endpoint_path_count 1 -sort_by_slack]
foreach path $feedthroughs {
  set start [get_full_name [get_property $path startpoint]]
  set end [get_full_name [get_property $path endpoint]]
  puts $summary "feedthrough $start $end"
}
puts $summary "feedthroughs [llength $feedthroughs]"

# Constraint gaps
# Every port other than the clock must have a minimum and a maximum delay,
# and every output and data pin must be timed. The check lists the ports and
# pins behind a gap in the log and gives 1 when it finds none.
set constraints_whole [check_setup -verbose -no_input_delay -no_output_delay \
  -unconstrained_endpoints]
puts $summary "constraint_gaps [expr {$constraints_whole ? 0 : 1}]"

# Count cells, macros and their area
set block [ord::get_db_block]
set dbu [$block getDbUnitsPerMicron]
set cells 0
set macros 0
set area 0.0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  set type [$master getType]
  if {$type eq "CORE"} {
    incr cells
  } elseif {$type eq "BLOCK"} {
    incr macros
  } else {
    continue
  }
  set area [expr {$area + double([$master getWidth]) * [$master getHeight] / ($dbu * $dbu)}]
}
puts $summary "cells $cells"
puts $summary "macros $macros"
puts $summary [format "area %.1f" $area]

# Count signal nets with pins to join and no wire
set unrouted 0
foreach net [$block getNets] {
  if {[$net isSpecial] || [$net getSigType] in {POWER GROUND}} {
    continue
  }
  if {[llength [$net getITerms]] + [llength [$net getBTerms]] < 2} {
    continue
  }
  if {[$net getWire] eq "NULL"} {
    incr unrouted
  }
}
puts $summary "unrouted $unrouted"
puts $summary "wiring_faults [check_wiring]"
close $summary
puts "Wrote $summary_file"
