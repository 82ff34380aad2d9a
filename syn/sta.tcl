# Slow-corner timing of the synthesized netlist (OpenROAD with OpenSTA)
foreach name {UM_NETLIST UM_SDC UM_LEF UM_LIBERTY UM_DONT_USE UM_TOP UM_TIMING_REPORT} {
  if {![info exists ::env($name)] || $::env($name) eq ""} {
    puts "ERROR: environment variable $name is not set"
    exit 1
  }
}

foreach lef $::env(UM_LEF) {
  read_lef $lef
}
foreach lib $::env(UM_LIBERTY) {
  read_liberty $lib
}
read_verilog $::env(UM_NETLIST)
link_design $::env(UM_TOP)
read_sdc -echo $::env(UM_SDC)
set_dont_use $::env(UM_DONT_USE)
set cells_before [llength [get_cells -hierarchical *]]
set unbuffered_slack [get_property [lindex [find_timing_paths -path_delay max \
  -group_path_count 1 -sort_by_slack] 0] slack]

# Flop outputs and selects drive up to a thousand pins straight from
# synthesis, which no layout leaves unbuffered. We swap the synthesis buffers
# for the fanout trees of repair_design -pre_placement, which sizes them for
# the pin loads alone, so the numbers below carry no wire load.
remove_buffers
repair_design -pre_placement
set cells_after [llength [get_cells -hierarchical *]]

# Unit of a pin: the first instance below the top, or the top for its own cells
proc unit_of {pin_name} {
  set slash [string last / $pin_name]
  if {$slash < 0} {
    return ""
  }
  set instance [string range $pin_name 0 [expr {$slash - 1}]]
  foreach separator {/ .} {
    set split [string first $separator $instance]
    if {$split > 0} {
      return [string range $instance 0 [expr {$split - 1}]]
    }
  }
  return "(top)"
}

proc path_row {path_end} {
  set start [get_full_name [get_property $path_end startpoint]]
  set end [get_full_name [get_property $path_end endpoint]]
  set slack [get_property $path_end slack]
  set unit [unit_of $end]
  if {$unit eq ""} {
    set unit [unit_of $start]
  }
  if {$unit eq ""} {
    set unit "(ports)"
  }
  return [list $unit $start $end $slack]
}

set report [open $::env(UM_TIMING_REPORT) w]

# Every endpoint's worst setup path, worst first
set path_ends [find_timing_paths -path_delay max -group_path_count 1000000 \
  -endpoint_path_count 1 -sort_by_slack]
set rows {}
foreach path_end $path_ends {
  lappend rows [path_row $path_end]
}
set rows [lsort -real -index 3 $rows]
if {[llength $rows] == 0} {
  puts "ERROR: no constrained setup paths found"
  exit 1
}

set worst_slack [lindex $rows 0 3]
set violating 0
set total_negative 0.0
foreach row $rows {
  set slack [lindex $row 3]
  if {$slack < 0} {
    incr violating
    set total_negative [expr {$total_negative + $slack}]
  }
}

puts $report "== Setup summary =="
puts $report [format "corner            slow (1.08 V, 125 C), no wire load"]
puts $report [format "unbuffered        %.3f ns worst slack before fanout repair" $unbuffered_slack]
puts $report [format "cells             %d after fanout repair, %d before" $cells_after $cells_before]
puts $report [format "endpoints         %d" [llength $rows]]
puts $report [format "worst slack       %.3f ns" $worst_slack]
puts $report [format "total negative    %.3f ns" $total_negative]
puts $report [format "violating         %d" $violating]
puts $report ""

# Worst endpoint of each unit
set units {}
foreach row $rows {
  set unit [lindex $row 0]
  if {![dict exists $units $unit]} {
    dict set units $unit $row
  }
}
puts $report "== Worst setup slack per unit =="
puts $report [format "%-22s %9s  %s" unit "slack/ns" "startpoint -> endpoint"]
foreach unit [lsort [dict keys $units]] {
  lassign [dict get $units $unit] unit start end slack
  puts $report [format "%-22s %9.3f  %s -> %s" $unit $slack $start $end]
}
puts $report ""

# Worst path of each endpoint from a register or macro, so register-to-register
# depth shows even where a port path is worse
set launch [concat [all_registers] \
  [get_cells -quiet -hierarchical -filter "ref_name =~ RM_IHPSG13_*"]]
set internal {}
foreach path_end [find_timing_paths -path_delay max -from $launch -group_path_count 1000000 \
  -endpoint_path_count 1 -sort_by_slack] {
  set row [path_row $path_end]
  lassign $row unit start end slack
  if {[string first / $end] < 0} {
    continue
  }
  if {![dict exists $internal $unit] || $slack < [lindex [dict get $internal $unit] 3]} {
    dict set internal $unit $row
  }
}
puts $report "== Worst register-to-register slack per unit =="
puts $report [format "%-22s %9s  %s" unit "slack/ns" "startpoint -> endpoint"]
foreach unit [lsort [dict keys $internal]] {
  lassign [dict get $internal $unit] unit start end slack
  puts $report [format "%-22s %9.3f  %s -> %s" $unit $slack $start $end]
}
puts $report ""

puts $report "== Ten worst setup paths =="
puts $report [format "%9s  %s" "slack/ns" "startpoint -> endpoint"]
foreach row [lrange $rows 0 9] {
  lassign $row unit start end slack
  puts $report [format "%9.3f  %s -> %s" $slack $start $end]
}
puts $report ""
close $report

# Full detail of the worst path for the log
report_checks -path_delay max -format full_clock_expanded -fields {fanout cap slew} \
  -digits 3
report_check_types -max_slew -max_capacitance -violators
exit 0
