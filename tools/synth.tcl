# Synthesis at the slow corner

# Read the arguments
# Words after the first five are -D NAME, -G NAME=VALUE and -B MODULE pairs
# (defines, top parameters and black boxes) and Liberty files, macros last.
lassign $argv top file_list sdc out_dir threads
set defines {}
set parameters {}
set boxes {}
set libs {}
set words [lrange $argv 5 end]
for {set i 0} {$i < [llength $words]} {incr i} {
  set word [lindex $words $i]
  if {$word eq "-D"} {
    incr i
    lappend defines [lindex $words $i]
  } elseif {$word eq "-G"} {
    incr i
    lappend parameters -parameter [lindex $words $i]
  } elseif {$word eq "-B"} {
    incr i
    lappend boxes -blackbox [lindex $words $i]
  } else {
    lappend libs $word
  }
}
set_thread_count $threads

# Read the cells
foreach lib $libs {
  read_liberty $lib
}
foreach pattern {*x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*} {
  set_dont_use -quiet $pattern
}

# Read and link the design
set define_words {}
foreach name $defines {
  lappend define_words -define $name
}
set list_words {}
set list_file [open $file_list]
foreach word [split [read $list_file]] {
  if {[regexp {^\+incdir\+(.*)$} $word -> folder]} {
    lappend list_words -include $folder
  } elseif {$word ne ""} {
    lappend list_words $word
  }
}
close $list_file
read_rtl -top $top {*}$define_words {*}$parameters {*}$boxes {*}$list_words

# Name the units after the modules of the top's instances
set unit_modules {}
foreach word $list_words {
  if {![string match *.v $word] || ![file exists $word]} {
    continue
  }
  set source [open $word]
  set text [read $source]
  close $source
  if {[regexp "(^|\n)\\s*module\\s+$top\\M" $text]} {
    foreach {match module instance} [regexp -all -inline \
        {\n\s*(\w+)\s*(?:#\s*\([^;]*?\))?\s*(u_\w+)\s*\(} $text] {
      dict set unit_modules $instance $module
    }
  }
}
set_design_rules -same_polarity
link_design $top
read_sdc $sdc

# Build the netlist
# Aim at nine tenths of the period, because placement and routing lengthen
# the wide selects and macro pins. Nets that reach eight or more register or
# macro data pins get their buffer trees here, so the timing of the netlist
# itself holds for them as well as the estimate.
set_layout_estimate -figures {aim 0.9 pin_trees 8}
# Keep the stages as hints for the equivalence check
synthesize -stages $out_dir/stages
write_netlist $out_dir/netlist.v
write_register_record -declared $out_dir/registers.tsv

# Report
puts "== cells"
report_cell_usage
puts "== estimate"
report_estimate -path_count 4
puts "== worst endpoints"
report_checks -path_count 40 -format end
puts "== worst path"
report_checks
puts "== worst macro pins"
set macro_pins {}
foreach cell [get_cells * -filter is_macro] {
  foreach pin [get_pins -of_objects $cell -filter "direction == input"] {
    lappend macro_pins $pin
  }
}
if {[llength $macro_pins] > 0} {
  report_checks -to $macro_pins -path_count 10 -format end
}
puts "== design rules"
report_check_types -max_slew -max_capacitance -max_fanout -violators
report_worst_slack
report_tns

# Fail on negative setup slack of the netlist
# The reports below still print, and the netlist stays for a look.
set setup_slack [worst_slack -max]

# Report cells, register bits and macros of each unit
# A register or macro belongs to the top-level instance that its name
# begins with.
proc unit_of {name} {
  global top unit_modules
  set dot [string first . $name]
  if {$dot <= 0} {
    return $top
  }
  set instance [string range $name 0 [expr {$dot - 1}]]
  if {[dict exists $unit_modules $instance]} {
    return "[dict get $unit_modules $instance] ($instance)"
  }
  return $instance
}

# Registers and macros carry the names of their instances. The logic cells
# of the flat netlist do not, so each goes to the first unit in whose fan-in
# cone it lies, and logic that no unit's register or macro reads goes to the
# top.
proc input_pins {cell} {
  return [get_pins -of_objects $cell -filter "direction == input && is_register_clock == false"]
}

set unit_counts {}
set unit_ends {}
foreach cell [all_registers -cells] {
  if {[get_property $cell is_macro]} {
    continue
  }
  set unit [unit_of [get_full_name $cell]]
  dict incr unit_counts "$unit,registers"
  dict incr unit_counts "$unit,cells"
  dict lappend unit_ends $unit {*}[input_pins $cell]
}
foreach cell [get_cells * -filter is_macro] {
  set unit [unit_of [get_full_name $cell]]
  dict incr unit_counts "$unit,macros"
  dict incr unit_counts "$unit,cells"
  dict lappend unit_ends $unit {*}[input_pins $cell]
}
set placed {}
foreach cell [all_registers -cells] {
  dict set placed [get_full_name $cell] 1
}
foreach cell [get_cells * -filter is_macro] {
  dict set placed [get_full_name $cell] 1
}
foreach unit [lsort [dict keys $unit_ends]] {
  foreach cell [get_fanin -to [dict get $unit_ends $unit] -only_cells] {
    set name [get_full_name $cell]
    if {![dict exists $placed $name]} {
      dict set placed $name 1
      dict incr unit_counts "$unit,cells"
    }
  }
}
foreach cell [get_cells *] {
  if {![dict exists $placed [get_full_name $cell]]} {
    dict incr unit_counts "$top,cells"
  }
}

# Group register bits by name, with every index as *
# Groups of more than 4,096 kept bits are the arrays that stay in flops
# above the size of the RAM wrapper. Their reasons are listed beside the
# constraints, and a group without one is reported as such.
set kept_bits {}
set constant_bits {}
set record [open $out_dir/registers.tsv]
while {[gets $record line] >= 0} {
  if {[string match #* $line]} {
    continue
  }
  lassign [split $line \t] source fate instance pin polarity detail
  regsub -all {\[[0-9]+\]} $source {[*]} group
  if {$fate eq "kept"} {
    dict incr kept_bits $group
  } elseif {[string match "constant *" $detail]} {
    dict incr constant_bits $group
    dict incr unit_counts "[unit_of $source],constant"
  }
}
close $record

set units {}
foreach key [dict keys $unit_counts] {
  dict set units [lindex [split $key ,] 0] 1
}
puts "== units"
puts [format "%-32s %10s %10s %8s %9s" unit cells registers macros constant]
set totals {cells 0 registers 0 macros 0 constant 0}
foreach unit [lsort [dict keys $units]] {
  set row [list $unit]
  foreach kind {cells registers macros constant} {
    set count 0
    if {[dict exists $unit_counts "$unit,$kind"]} {
      set count [dict get $unit_counts "$unit,$kind"]
    }
    lappend row $count
    dict incr totals $kind $count
  }
  puts [format "%-32s %10d %10d %8d %9d" {*}$row]
}
puts [format "%-32s %10d %10d %8d %9d" "all of $top" {*}[dict values $totals]]
puts "(constant: register bits that synthesis found to hold a constant)"

# Read the reasons for arrays kept in flops
set reasons {}
set reason_file [file join [file dirname $sdc] flop_arrays.tsv]
set reason_list [open $reason_file]
while {[gets $reason_list line] >= 0} {
  if {$line eq "" || [string match #* $line]} {
    continue
  }
  lassign [split $line \t] group reason
  dict set reasons $group $reason
}
close $reason_list

puts "== arrays in flops over 4096 bits"
foreach group [lsort [dict keys $kept_bits]] {
  set bits [dict get $kept_bits $group]
  if {$bits <= 4096} {
    continue
  }
  # A listed group names the array from its unit down, so it also fits the
  # same array inside a larger design
  set reason "no reason listed in $reason_file"
  dict for {listed text} $reasons {
    set start [expr {[string length $group] - [string length $listed]}]
    if {$start >= 0 && [string range $group $start end] eq $listed &&
        ($start == 0 || [string index $group [expr {$start - 1}]] eq ".")} {
      set reason $text
    }
  }
  puts [format "%-64s %8d  %s" $group $bits $reason]
}

puts "== constant register bits"
set constant_total 0
foreach group [lsort [dict keys $constant_bits]] {
  set bits [dict get $constant_bits $group]
  incr constant_total $bits
  puts [format "%-64s %8d" $group $bits]
}
puts [format "%-64s %8d" "all constant bits" $constant_total]

# Report each top-level instance apart
set instances {}
foreach cell [get_cells *] {
  set name [get_full_name $cell]
  set dot [string first . $name]
  if {$dot > 0} {
    dict set instances [string range $name 0 [expr {$dot - 1}]] 1
  }
}
foreach instance [lsort [dict keys $instances]] {
  set endpoints [get_pins -quiet $instance.*/D]
  if {[llength $endpoints] == 0} {
    continue
  }
  puts "== worst endpoints in $instance"
  report_checks -to $endpoints -path_count 5 -format end
  report_checks -to $endpoints
}

# End with the setup check
if {$setup_slack >= 1e29} {
  puts "synthesis: no path is timed, so the run fails"
  exit 1
}
if {$setup_slack < 0} {
  puts [format "synthesis: negative setup slack %.1f ps, so the run fails" $setup_slack]
  exit 1
}
puts [format "synthesis: setup slack %.1f ps" $setup_slack]
