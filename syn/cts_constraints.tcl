# Constraints once the clock tree is built

set ::um_syn_dir [file dirname [file normalize [info script]]]

# Clock uncertainty
# The propagated clock carries the tree's own skew, so setup keeps only the
# PHY clock's 0.10 ns of cycle-to-cycle jitter. Hold keeps 0.05 ns for
# variation of the tree's branch delays within one corner, which the slow and
# fast corners do not model.
proc um_set_tree_uncertainty {} {
  set_clock_uncertainty -setup 0.10 [get_clocks clk]
  set_clock_uncertainty -hold 0.05 [get_clocks clk]
}

# Port reference
# The flops on the far side of every port hang on the same tree as this
# design's own, so with an ideal edge at the ports a tree of 2 to 3 ns makes
# every input look early and every output late. We time the ports from the
# arrival at one of our own register clock pins instead, the one nearest the
# mean arrival, in each corner and each check.
proc um_reference_ports {} {
  set arrivals {}
  set sum 0.0
  foreach pin [all_registers -clock_pins] {
    set arrival [get_property $pin arrival_max_rise]
    if {[string is double -strict $arrival]} {
      lappend arrivals [list $pin $arrival]
      set sum [expr {$sum + $arrival}]
    }
  }
  if {[llength $arrivals] == 0} {
    error "no register clock pin has a clock arrival"
  }
  set mean [expr {$sum / [llength $arrivals]}]
  set nearest [lindex [lsort -real -index 1 [lmap entry $arrivals {
    list [lindex $entry 0] [expr {abs([lindex $entry 1] - $mean)}]
  }]] 0]

  set ::um_port_reference_pin [lindex $nearest 0]
  source [file join $::um_syn_dir constraint.sdc]
  set_propagated_clock [get_clocks clk]
  um_set_tree_uncertainty
  puts [format "port reference %s, mean register clock arrival %.3f ns over %d pins" \
    [get_full_name $::um_port_reference_pin] $mean [llength $arrivals]]
  return $mean
}

um_set_tree_uncertainty

# In the flow's clock tree step this file is read before the tree exists, so
# the ports are referenced in front of the repair that follows the tree.
if {[info commands repair_timing_helper] ne "" &&
    [info commands um_flow_repair_timing_helper] eq ""} {
  rename repair_timing_helper um_flow_repair_timing_helper
  proc repair_timing_helper {args} {
    um_reference_ports
    um_flow_repair_timing_helper {*}$args
  }
}
