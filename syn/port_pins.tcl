# Pins of um_port_crossings: each message port's pins in one group at its own stretch of edge
#
# The input ports take the bottom edge and the output ports the top edge, a quarter each in
# port order, so that each crossing's port side can be placed at its pins. The core-side pins
# are left to the pin placer.
set die [ord::get_die_area]
set left [lindex $die 0]
set width [expr {[lindex $die 2] - $left}]
set block [ord::get_db_block]

foreach prefix {s_axis m_axis} edge {bottom top} {
  for {set port 0} {$port < 4} {incr port} {
    set names {}
    foreach bterm [$block getBTerms] {
      if {[string match "${prefix}${port}_*" [$bterm getName]]} {
        lappend names [$bterm getName]
      }
    }
    if {[llength $names] == 0} {
      error "no pins of ${prefix}${port}"
    }
    set start [expr {$left + $port * $width / 4.0}]
    set end [expr {$start + $width / 4.0}]
    set_io_pin_constraint -pin_names $names -region [format "%s:%.1f-%.1f" $edge $start $end]
    set_io_pin_constraint -group -pin_names $names
  }
}
