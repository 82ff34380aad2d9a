# Sign-off checks of the routed design: routing, router DRC, setup and hold per corner
foreach name {UM_RESULTS UM_DRC_REPORT UM_ROUTE_LOG UM_SDC UM_SLOW_LIBS UM_FAST_LIBS UM_PNR_REPORT} {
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
read_db $::env(UM_RESULTS)/6_final.odb
read_sdc $::env(UM_SDC)
set_propagated_clock [all_clocks]
read_spef $::env(UM_RESULTS)/6_final.spef

set report [open $::env(UM_PNR_REPORT) w]
puts $report "Layout of [[ord::get_db_block] getName] at 12.5 ns"
set failures 0

# Routing
set block [ord::get_db_block]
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

puts $report "== Timing, extracted parasitics =="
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

puts $report "== Design =="
puts $report [format "instances         %d" [llength [$block getInsts]]]
set die [$block getDieArea]
puts $report [format "die               %.1f x %.1f um" \
  [ord::dbu_to_microns [$die dx]] [ord::dbu_to_microns [$die dy]]]
puts $report ""
set unit [expr {[info exists ::env(UM_UNIT)] ? $::env(UM_UNIT) : [$block getName]}]
puts $report [expr {$failures == 0 ? "PNR PASS $unit" : "PNR FAIL $unit"}]
close $report

foreach corner {slow fast} {
  report_checks -path_delay max -scenes $corner -format full_clock_expanded -digits 3
  report_checks -path_delay min -scenes $corner -format full_clock_expanded -digits 3
}
exit 0
