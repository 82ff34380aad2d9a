# Constraints once the clock tree is built

set ::um_syn_dir [file dirname [file normalize [info script]]]

# The SDC of this design, read again once the ports are referenced. The flow
# names it in SDC_FILE, and make pnr does so for the checks after the flow.
if {[info exists ::env(SDC_FILE)] && $::env(SDC_FILE) ne ""} {
  set ::um_sdc_file $::env(SDC_FILE)
} else {
  set ::um_sdc_file [file join $::um_syn_dir constraint.sdc]
}

# Clock uncertainty
# The propagated clock carries the tree's own skew, so setup keeps only the
# PHY clock's 0.10 ns of cycle-to-cycle jitter. Hold keeps 0.05 ns for
# variation of the tree's branch delays within one corner, which the slow and
# fast corners do not model. The message-port clocks of um_port_crossings take
# the same values, because nothing better is known of them.
proc um_set_tree_uncertainty {} {
  foreach clock [all_clocks] {
    set_clock_uncertainty -setup 0.10 $clock
    set_clock_uncertainty -hold 0.05 $clock
  }
}

# Port reference
# The flops on the far side of every port hang on the same tree as this
# design's own, so with an ideal edge at the ports a tree of 2 to 3 ns makes
# every input look early and every output late. We time the ports from the
# arrival at one of our own register clock pins instead, the one nearest the
# mean arrival, in each corner and each check. A design with several clocks
# (um_port_crossings) gets one such pin per clock, and each port is timed from
# the pin of its own clock. The mean of clk is returned.
proc um_reference_pin {pins} {
  set arrivals {}
  set sum 0.0
  foreach pin $pins {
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
  return [list [lindex $nearest 0] $mean [llength $arrivals]]
}

proc um_reference_ports {} {
  set clocks [all_clocks]
  set ::um_port_reference_pins [dict create]
  set clk_mean {}
  foreach clock $clocks {
    set name [get_name $clock]
    if {[llength $clocks] == 1} {
      set pins [all_registers -clock_pins]
    } else {
      set pins [all_registers -clock_pins -clock $clock]
    }
    lassign [um_reference_pin $pins] pin mean count
    dict set ::um_port_reference_pins $name $pin
    if {$name eq "clk"} {
      set ::um_port_reference_pin $pin
      set clk_mean $mean
    }
    set label [expr {[llength $clocks] == 1 ? "port reference" : "port reference of $name"}]
    puts [format "%s %s, mean register clock arrival %.3f ns over %d pins" \
      $label [get_full_name $pin] $mean $count]
  }
  if {$clk_mean eq ""} {
    error "no clock named clk"
  }

  source $::um_sdc_file
  set_propagated_clock [all_clocks]
  um_set_tree_uncertainty
  return $clk_mean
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
