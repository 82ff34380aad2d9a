# Sign-off checks of the routed design: routing, router DRC, setup and hold per corner
#
# With UM_STAGE=place the whole instance is checked after global placement
# instead. It is timed with wire parasitics estimated from the placement and
# an ideal clock, because it has no clock tree yet.
set placed [expr {[info exists ::env(UM_STAGE)] && $::env(UM_STAGE) eq "place"}]
set required {UM_RESULTS UM_SDC UM_SLOW_LIBS UM_FAST_LIBS UM_PNR_REPORT}
lappend required {*}[expr {$placed ? "UM_SET_RC" : "UM_DRC_REPORT UM_ROUTE_LOG"}]
foreach name $required {
  if {![info exists ::env($name)] || $::env($name) eq ""} {
    puts "ERROR: environment variable $name is not set"
    exit 1
  }
}

define_corners slow fast
foreach lib $::env(UM_SLOW_LIBS) {
  read_liberty -corner slow $lib
}
foreach lib $::env(UM_FAST_LIBS) {
  read_liberty -corner fast $lib
}
if {$placed} {
  read_db $::env(UM_RESULTS)/3_3_place_gp.odb
  read_sdc $::env(UM_SDC)
  source $::env(UM_SET_RC)
  estimate_parasitics -placement
} else {
  read_db $::env(UM_RESULTS)/6_final.odb
  read_sdc $::env(UM_SDC)
  set_propagated_clock [all_clocks]
  source [file join [file dirname [file normalize [info script]]] cts_constraints.tcl]
  read_spef $::env(UM_RESULTS)/6_final.spef
  set port_latency [um_reference_ports]
}

set report [open $::env(UM_PNR_REPORT) w]
set block [ord::get_db_block]
if {$placed} {
  puts $report "Global placement of [$block getName] at 12.5 ns, ideal clock with the uncertainty of constraint.sdc"
} else {
  puts $report "Layout of [$block getName] at 12.5 ns, propagated clock with the uncertainty of cts_constraints.tcl"
  puts $report [format "ports timed from %s (mean register clock arrival %.3f ns)" \
    [get_full_name $::um_port_reference_pin] $port_latency]
  # The message-port clocks of um_port_crossings, each port timed from a pin of its own clock
  foreach clock [lsort [dict keys $::um_port_reference_pins]] {
    if {$clock ne "clk"} {
      puts $report [format "%s at %.2f ns, its ports timed from %s" $clock \
        [get_property [get_clocks $clock] period] \
        [get_full_name [dict get $::um_port_reference_pins $clock]]]
    }
  }
}
set failures 0

# Floorplan and macros
proc area {box} {
  return [expr {[ord::dbu_to_microns [$box dx]] * [ord::dbu_to_microns [$box dy]]}]
}

if {$placed} {
  set die [$block getDieArea]
  set core [$block getCoreArea]
  set cell_count 0
  set cell_area 0.0
  set macros {}
  set macro_area 0.0
  foreach inst [$block getInsts] {
    set master [$inst getMaster]
    set inst_area [expr {[ord::dbu_to_microns [$master getWidth]] * \
      [ord::dbu_to_microns [$master getHeight]]}]
    if {[$master isBlock]} {
      lappend macros $inst
      set macro_area [expr {$macro_area + $inst_area}]
    } elseif {![$master isFiller] && [$master getType] ne "CORE_WELLTAP"} {
      incr cell_count
      set cell_area [expr {$cell_area + $inst_area}]
    }
  }
  if {$cell_count == 0 || [llength $macros] == 0} {
    puts "ERROR: no standard cells or no macros in the placed design"
    exit 1
  }
  puts $report "== Floorplan =="
  puts $report [format "die               %.1f x %.1f um (%.2f mm2)" \
    [ord::dbu_to_microns [$die dx]] [ord::dbu_to_microns [$die dy]] [expr {[area $die] / 1e6}]]
  puts $report [format "core              %.1f x %.1f um (%.2f mm2)" \
    [ord::dbu_to_microns [$core dx]] [ord::dbu_to_microns [$core dy]] [expr {[area $core] / 1e6}]]
  puts $report [format "standard cells    %d, %.2f mm2" $cell_count [expr {$cell_area / 1e6}]]
  puts $report [format "macros            %d, %.2f mm2" [llength $macros] [expr {$macro_area / 1e6}]]
  puts $report [format "core utilization  %.1f%%" \
    [expr {100.0 * ($cell_area + $macro_area) / [area $core]}]]
  puts $report [format "cell density      %.1f%% of the core outside the macros" \
    [expr {100.0 * $cell_area / ([area $core] - $macro_area)}]]
  puts $report ""

  # Macro columns by unit
  puts $report "== Macros =="
  puts $report [format "%-16s %-32s %7s %10s %18s" unit master macros "left/um" "bottom-top/um"]
  set columns {}
  foreach inst $macros {
    set box [$inst getBBox]
    set key [list [lindex [split [$inst getName] /] 0] [[$inst getMaster] getName] \
      [ord::dbu_to_microns [$box xMin]]]
    dict lappend columns $key [ord::dbu_to_microns [$box yMin]] [ord::dbu_to_microns [$box yMax]]
  }
  foreach key [lsort -dictionary [dict keys $columns]] {
    lassign $key unit master left
    set edges [lsort -real [dict get $columns $key]]
    puts $report [format "%-16s %-32s %7d %10.1f %18s" $unit $master \
      [expr {[llength $edges] / 2}] $left \
      [format "%.1f-%.1f" [lindex $edges 0] [lindex $edges end]]]
  }
  foreach inst $macros {
    if {[$inst getPlacementStatus] ni {FIRM LOCKED COVER}} {
      puts $report "  not fixed [$inst getName]"
      incr failures
    }
  }
  puts $report ""
} else {
  # Routing
  set signal_nets 0
  set unrouted {}
  foreach net [$block getNets] {
    if {[$net isSpecial] || [$net getSigType] in {POWER GROUND}} {
      continue
    }
    set terms [expr {[llength [$net getITerms]] + [llength [$net getBTerms]]}]
    if {$terms < 2} {
      continue
    }
    incr signal_nets
    if {[$net getWire] eq "NULL"} {
      lappend unrouted [$net getName]
    }
  }
  puts $report "== Routing =="
  puts $report [format "signal nets       %d" $signal_nets]
  puts $report [format "unrouted nets     %d" [llength $unrouted]]
  foreach name [lrange $unrouted 0 9] {
    puts $report "  unrouted $name"
  }
  if {[llength $unrouted] != 0 || $signal_nets == 0} {
    incr failures
  }

  # Router DRC
  # Without a violation report we fall back to the count of the router's last
  # iteration in its log.
  if {[file exists $::env(UM_DRC_REPORT)]} {
    set drc_file [open $::env(UM_DRC_REPORT)]
    set violations [regexp -all -line {^\s*violation type} [read $drc_file]]
    close $drc_file
  } else {
    set log_file [open $::env(UM_ROUTE_LOG)]
    set counts [regexp -all -inline -line {Number of violations = (\d+)} [read $log_file]]
    close $log_file
    if {[llength $counts] == 0} {
      puts "ERROR: no router DRC report and no violation count in $::env(UM_ROUTE_LOG)"
      exit 1
    }
    set violations [lindex $counts end]
  }
  puts $report [format "router DRC        %d violations" $violations]
  if {$violations != 0} {
    incr failures
  }
  puts $report ""
}

# Timing per corner
proc corner_slack {corner min_max} {
  set path_ends [find_timing_paths -scenes $corner -path_delay $min_max -sort_by_slack \
    -group_path_count 100000 -endpoint_path_count 1]
  if {[llength $path_ends] == 0} {
    puts "ERROR: no $min_max paths at the $corner corner"
    exit 1
  }
  set violating 0
  foreach path_end $path_ends {
    if {[get_property $path_end slack] < 0} {
      incr violating
    }
  }
  return [list [get_property [lindex $path_ends 0] slack] $violating]
}

if {$placed} {
  puts $report "== Timing, parasitics estimated from placement, ideal clock =="
} else {
  puts $report "== Timing, extracted parasitics =="
}
puts $report [format "%-6s %12s %10s %12s %10s" corner "setup/ns" violating "hold/ns" violating]
foreach corner {slow fast} {
  lassign [corner_slack $corner max] setup_wns setup_violating
  lassign [corner_slack $corner min] hold_wns hold_violating
  puts $report [format "%-6s %12.3f %10d %12.3f %10d" $corner $setup_wns $setup_violating \
    $hold_wns $hold_violating]
  if {$setup_wns < 0 || $hold_wns < 0} {
    incr failures
  }
}
puts $report ""

if {!$placed} {
  puts $report "== Design =="
  puts $report [format "instances         %d" [llength [$block getInsts]]]
  set die [$block getDieArea]
  puts $report [format "die               %.1f x %.1f um" \
    [ord::dbu_to_microns [$die dx]] [ord::dbu_to_microns [$die dy]]]
  puts $report ""
}
set unit [expr {[info exists ::env(UM_UNIT)] ? $::env(UM_UNIT) : [$block getName]}]
set verdict [expr {$failures == 0 ? "PASS" : "FAIL"}]
puts $report [expr {$placed ? "PLACE $verdict $unit" : "PNR $verdict $unit"}]
close $report

foreach corner {slow fast} {
  report_checks -path_delay max -scenes $corner -format full_clock_expanded -digits 3
  report_checks -path_delay min -scenes $corner -format full_clock_expanded -digits 3
}
exit 0
