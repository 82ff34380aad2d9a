# Umangite-LL timing constraints, one clock at 80 MHz

set clk_period 12.5
set clk_port [get_ports clk]
create_clock -name clk -period $clk_period $clk_port

# Clock uncertainty before the clock tree
# The clock is recovered by the PHY, and we budget 0.10 ns of cycle-to-cycle
# jitter on it, which shortens a setup path but cancels on a hold path, whose
# launch and capture share one edge. Until the tree is built the clock is
# ideal, so 0.25 ns is added to both checks for the skew we expect the tree to
# leave between two flops of one unit. From clock tree synthesis on, the flow
# replaces these values with those of cts_constraints.tcl.
set clock_jitter 0.10
set expected_skew 0.25
set_clock_uncertainty -setup [expr {$clock_jitter + $expected_skew}] [get_clocks clk]
set_clock_uncertainty -hold $expected_skew [get_clocks clk]

# Port budget
# The neighbouring logic on the message, register and PHY ports runs on the
# same clock, so we give it 40% of the period on either side of the boundary
# (max delays of 5.0 ns) and assume 5% of the period (0.625 ns) as its fastest
# clock-to-output or shortest path to a flop (min delays).
set io_max_delay [expr {0.40 * $clk_period}]
set io_min_delay [expr {0.05 * $clk_period}]
set data_inputs [lsearch -all -inline -not -exact [all_inputs] $clk_port]

# Port reference
# The delays are taken from the clock edge until the tree is built. From then
# on cts_constraints.tcl names a register clock pin of this design, and the
# file is read again so that every delay starts at that pin's arrival.
set reference {}
if {[info exists ::um_port_reference_pin]} {
  set reference [list -reference_pin $::um_port_reference_pin]
}

set_input_delay -max $io_max_delay -clock clk {*}$reference $data_inputs
set_input_delay -min $io_min_delay -clock clk {*}$reference $data_inputs
set_output_delay -max $io_max_delay -clock clk {*}$reference [all_outputs]
set_output_delay -min $io_min_delay -clock clk {*}$reference [all_outputs]

# Unit reset
# Inside um_link every unit's rst_n is driven by its own flop in the reset
# tree, so a unit laid out alone gives that port a fifth of the period (one
# clock-to-output and the wire) in place of the neighbour's 40%. The whole
# instance, whose rst_n comes from outside, keeps the port budget.
set whole_instance [expr {[llength [get_ports -quiet phy_signal_detect*]] > 0}]
set unit_reset [get_ports -quiet rst_n]
if {!$whole_instance && [llength $unit_reset] > 0} {
  set_input_delay -max [expr {0.20 * $clk_period}] -clock clk {*}$reference $unit_reset
}

set_driving_cell -lib_cell sg13g2_buf_4 -pin X $data_inputs
set_load 0.01 [all_outputs]

# Signal detect
# phy_signal_detect comes from the PHY's analog detector with no timing
# relation to clk, so only its path into the synchronizer's first stage is
# cut. Every other path, including the second stage, stays timed. A unit laid
# out alone has no such port.
set detect_ports [get_ports -quiet phy_signal_detect*]
if {$whole_instance} {
  set_false_path -from $detect_ports -to [get_cells {u_signal_detect_sync.first_stage*}]
}
