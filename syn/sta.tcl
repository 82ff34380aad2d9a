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
set cells_before 0
set netlist_top_cells {}
foreach cell [get_cells -hierarchical *] {
  incr cells_before
  set name [get_full_name $cell]
  if {[string first / $name] < 0} {
    dict set netlist_top_cells $name 1
  }
}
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

# Unit-to-unit paths
# A unit laid out alone is timed against the port budget on each side of its
# boundary, which does not bound a path that is combinational in both
# neighbours. One path group per capturing unit gives the worst path from
# each launching unit into each other unit in one search per launching unit.
set launch_by_unit {}
foreach cell $launch {
  dict lappend launch_by_unit [unit_of "[get_full_name $cell]/"] $cell
}
dict for {unit cells} $launch_by_unit {
  group_path -name "into_$unit" -to $cells
}

# Cells on a path after its launch pin, by unit, and the buffers that
# repair_design added, which belong to no unit
proc path_depth {path_end} {
  global netlist_top_cells
  set depth {}
  set inserted 0
  set points [lrange [get_property $path_end points] 1 end]
  foreach point $points {
    set pin [get_property $point pin]
    if {[get_property $pin direction] ne "output"} {
      continue
    }
    set name [get_full_name $pin]
    set instance [string range $name 0 [expr {[string last / $name] - 1}]]
    if {[string first / $instance] < 0 && ![dict exists $netlist_top_cells $instance]} {
      incr inserted
    } else {
      dict incr depth [unit_of $name]
    }
  }
  return [list $depth $inserted]
}

set crossings {}
foreach unit [lsort [dict keys $launch_by_unit]] {
  foreach path_end [find_timing_paths -path_delay max -from [dict get $launch_by_unit $unit] \
    -group_path_count 1 -endpoint_path_count 1] {
    set end_unit [unit_of [get_full_name [get_property $path_end endpoint]]]
    if {$end_unit eq $unit || ![dict exists $launch_by_unit $end_unit]} {
      continue
    }
    lassign [path_depth $path_end] depth inserted
    set between {}
    dict for {other cells} $depth {
      if {$other ne $unit && $other ne $end_unit} {
        lappend between "$other $cells"
      }
    }
    lappend crossings [list $unit $end_unit [get_property $path_end slack] \
      [expr {[dict exists $depth $unit] ? [dict get $depth $unit] : 0}] \
      [expr {[llength $between] ? [join $between ", "] : "-"}] \
      [expr {[dict exists $depth $end_unit] ? [dict get $depth $end_unit] : 0}] $inserted \
      [get_full_name [get_property $path_end startpoint]] \
      [get_full_name [get_property $path_end endpoint]]]
  }
}
if {[llength $crossings] == 0} {
  puts "ERROR: no path from one unit into another found"
  exit 1
}

puts $report "== Unit-to-unit paths =="
puts $report "Worst path from each unit into each other unit, worst first. The launch and"
puts $report "capture columns count the cells on the path in each of the two units, after"
puts $report "the launching flop or macro. Buffers were added by repair_design and belong"
puts $report "to no unit. The last column lists the cells in any unit passed through."
puts $report [format "%-16s %-16s %9s %7s %8s %8s  %s" launch capture "slack/ns" launch capture \
  buffers through]
foreach crossing [lsort -real -index 2 $crossings] {
  lassign $crossing unit end_unit slack from_depth between to_depth inserted
  puts $report [format "%-16s %-16s %9.3f %7d %8d %8d  %s" $unit $end_unit $slack $from_depth \
    $to_depth $inserted $between]
}
puts $report ""
puts $report "Ten worst of these, start and end points"
foreach crossing [lrange [lsort -real -index 2 $crossings] 0 9] {
  lassign $crossing unit end_unit slack from_depth between to_depth inserted start end
  puts $report [format "%9.3f  %s -> %s" $slack $start $end]
}
puts $report ""
close $report

# Full detail of the worst path for the log
report_checks -path_delay max -format full_clock_expanded -fields {fanout cap slew} \
  -digits 3
report_check_types -max_slew -max_capacitance -violators
exit 0
