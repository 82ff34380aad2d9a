# Umangite-LL timing constraints of um_port_crossings, clk and the eight message-port clocks

set clk_period 12.5
set port_period 6.25
set clk_port [get_ports clk]
set port_names {s_axis0 s_axis1 s_axis2 s_axis3 m_axis0 m_axis1 m_axis2 m_axis3}

# Clocks
# Every port clock is timed at 160 MHz, the fastest that a port may run.
create_clock -name clk -period $clk_period $clk_port
set clock_ports [list $clk_port]
foreach port $port_names {
  create_clock -name ${port}_clk -period $port_period [get_ports ${port}_clk]
  lappend clock_ports [get_ports ${port}_clk]
}

# Clock uncertainty before the clock tree
# clk takes the 0.10 ns of jitter and 0.25 ns of expected skew of constraint.sdc. Nothing better
# is known of the port clocks until their trees are built, so they take the same. From clock
# tree synthesis on, cts_constraints.tcl replaces these values for every clock.
set clock_jitter 0.10
set expected_skew 0.25
foreach clock [all_clocks] {
  set_clock_uncertainty -setup [expr {$clock_jitter + $expected_skew}] $clock
  set_clock_uncertainty -hold $expected_skew $clock
}

# Clock groups
# Each port clock is asynchronous to clk and to every other port clock. The paths between them
# stay timed (-allow_paths), because OpenSTA drops a maximum delay between the clocks of a plain
# asynchronous group. Every other path between two clocks is then timed against an arbitrary
# pair of edges, and make port-timing fails on any such path.
set_clock_groups -asynchronous -allow_paths -group clk \
  -group s_axis0_clk -group s_axis1_clk -group s_axis2_clk -group s_axis3_clk \
  -group m_axis0_clk -group m_axis1_clk -group m_axis2_clk -group m_axis3_clk

# Port reference
# As in constraint.sdc, the delays start at the clock edge until the trees are built. From then
# on cts_constraints.tcl names one register clock pin per clock and reads this file again.
proc um_reference {clock} {
  if {[info exists ::um_port_reference_pins] && [dict exists $::um_port_reference_pins $clock]} {
    return [list -reference_pin [dict get $::um_port_reference_pins $clock]]
  }
  return {}
}

# Message ports
# Each port keeps the port budget of constraint.sdc against its own clock: 40% of the period
# for the neighbouring logic and 5% as its fastest path. A port reset gets 20% instead, because
# it comes from a reset flop on the neighbour's side and reaches tready or tvalid through one
# gate.
set port_max_delay [expr {0.40 * $port_period}]
set port_min_delay [expr {0.05 * $port_period}]
set port_reset_delay [expr {0.20 * $port_period}]
set port_inputs {}
set port_outputs {}
foreach port $port_names {
  set clock ${port}_clk
  set reference [um_reference $clock]
  set inputs [get_ports -quiet [list ${port}_tvalid ${port}_tready ${port}_tdata* ${port}_tkeep* \
    ${port}_tlast ${port}_rst_n] -filter "direction == input"]
  set outputs [get_ports -quiet [list ${port}_tvalid ${port}_tready ${port}_tdata* ${port}_tkeep* \
    ${port}_tlast ${port}_tuser] -filter "direction == output"]
  set_input_delay -max $port_max_delay -clock $clock {*}$reference $inputs
  set_input_delay -min $port_min_delay -clock $clock {*}$reference $inputs
  set_input_delay -max $port_reset_delay -clock $clock {*}$reference [get_ports ${port}_rst_n]
  set_output_delay -max $port_max_delay -clock $clock {*}$reference $outputs
  set_output_delay -min $port_min_delay -clock $clock {*}$reference $outputs
  lappend port_inputs {*}$inputs
  lappend port_outputs {*}$outputs
}

# Core-side pins
# At integration the core-side pins are nets inside the block, between the crossings and the
# packer's port registers or the receive message buffer, all on the one tree of clk. We give
# each side half of the period, so an input arrives 6.25 ns after the edge and an output must
# leave by then. The packer's tready is the late input, because it comes through the credit
# check from a 5.0 ns input of the block. The minimum delay is the port budget's 5%. The
# crossings' rst_n comes from its own flop in the reset tree and gets a fifth of the period,
# as a unit reset does in constraint.sdc.
set core_max_delay [expr {0.50 * $clk_period}]
set core_min_delay [expr {0.05 * $clk_period}]
set data_inputs [lsearch -all -inline -not -exact [all_inputs] $clk_port]
foreach port $clock_ports {
  set data_inputs [lsearch -all -inline -not -exact $data_inputs $port]
}
set core_inputs {}
foreach input $data_inputs {
  if {[lsearch -exact $port_inputs $input] < 0} {
    lappend core_inputs $input
  }
}
set core_outputs {}
foreach output [all_outputs] {
  if {[lsearch -exact $port_outputs $output] < 0} {
    lappend core_outputs $output
  }
}
set reference [um_reference clk]
set_input_delay -max $core_max_delay -clock clk {*}$reference $core_inputs
set_input_delay -min $core_min_delay -clock clk {*}$reference $core_inputs
set_input_delay -max [expr {0.20 * $clk_period}] -clock clk {*}$reference [get_ports rst_n]
set_output_delay -max $core_max_delay -clock clk {*}$reference $core_outputs
set_output_delay -min $core_min_delay -clock clk {*}$reference $core_outputs

set_driving_cell -lib_cell sg13g2_buf_4 -pin X $data_inputs
set_load 0.01 [all_outputs]

# Crossings
# Every flop output that enters a first synchronizer stage must arrive within 5.0 ns, below the
# fastest period, so that the bits of one Gray value reach the other side within one period of
# each other. An entry of FIFO storage is read at least one reader period after its pointer step
# reaches the second stage, so a path from storage gets one period of the reader's clock: clk
# for the ingress FIFOs and the output port's clock for the egress banks. Hold is not checked
# on these paths, because their clock edges have no fixed relation.
set first_stages [get_cells *first_stage*]
set ingress_storage [get_cells g_ingress*u_fifo.storage*]
set egress_storage [get_cells g_egress*u_fifo.storage*]
set output_clocks [get_clocks m_axis*_clk]
set_max_delay -ignore_clock_latency 5.0 -from [all_registers] -to $first_stages
set_max_delay -ignore_clock_latency $clk_period -from $ingress_storage -to [get_clocks clk]
set_max_delay -ignore_clock_latency $port_period -from $egress_storage -to $output_clocks
set_false_path -hold -from [all_registers] -to $first_stages
set_false_path -hold -from $ingress_storage -to [get_clocks clk]
set_false_path -hold -from $egress_storage -to $output_clocks
