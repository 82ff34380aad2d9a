# OpenSTA of the egress crossing netlist from syn/egress_timing.tcl, slow corner, without wires.
# The port side is timed at 160 MHz and the core side at 80 MHz, with the crossing constraints of
# the port clock plan and the port budget of 40% (20% for the port reset).
foreach name {UM_TIMING_DIR FLOW_HOME} {
  if {![info exists ::env($name)] || $::env($name) eq ""} {
    error "egress timing: environment variable $name is not set"
  }
}
set out $::env(UM_TIMING_DIR)
read_liberty $::env(FLOW_HOME)/platforms/ihp-sg13g2/lib/sg13g2_stdcell_slow_1p08V_125C.lib
read_verilog $out/um_egress_crossing.v
link_design um_egress_crossing

set core_period 12.5
set port_period 6.25
set uncertainty 0.35
create_clock -name clk -period $core_period [get_ports clk]
create_clock -name m_clk -period $port_period [get_ports m_clk]
set_clock_uncertainty -setup $uncertainty [all_clocks]
set_clock_groups -asynchronous -allow_paths -group clk -group m_clk

# Port budget
set core_inputs [get_ports {rst_n bank_write* bank_row*}]
set core_outputs [get_ports {bank_free* core_*}]
set port_outputs [get_ports {m_tvalid m_tdata* m_tkeep* m_tlast m_tuser}]
set_input_delay -max [expr {0.40 * $core_period}] -clock clk $core_inputs
set_input_delay -max [expr {0.20 * $core_period}] -clock clk [get_ports rst_n]
set_output_delay -max [expr {0.40 * $core_period}] -clock clk $core_outputs
set_input_delay -max [expr {0.40 * $port_period}] -clock m_clk [get_ports m_tready]
set_input_delay -max [expr {0.20 * $port_period}] -clock m_clk [get_ports m_rst_n]
set_output_delay -max [expr {0.40 * $port_period}] -clock m_clk $port_outputs
set_driving_cell -lib_cell sg13g2_buf_4 -pin X [concat $core_inputs [get_ports {m_tready m_rst_n}]]
set_load 0.01 [all_outputs]

# Crossings
set storage [get_cells -hierarchical *storage*]
set first_stages [get_cells -hierarchical *first_stage*]
set all_flops [get_cells -hierarchical -filter "ref_name =~ sg13g2_df*"]
set_max_delay -ignore_clock_latency 5.0 -from $all_flops -to $first_stages
set_max_delay -ignore_clock_latency $port_period -from $storage \
  -to [get_cells -hierarchical {*u_output* *syndrome_held* *state_copy* *drop_count_copy* \
  *u_stop_sync.async_in* *u_read_sync.async_in*}]

proc section {title} {
  puts "\n==== $title"
}

section "port side, worst path into the port state and read pointers (equality check)"
report_checks -path_delay max -from [get_clocks m_clk] \
  -to [get_cells -hierarchical {*state_copy* *drop_count_copy* *u_stop_sync.async_in* \
  *u_read_sync.async_in*}] -format full -digits 2
section "port side, from bank storage into the port state (one reader period)"
report_checks -path_delay max -from $storage \
  -to [get_cells -hierarchical {*state_copy* *drop_count_copy* *u_stop_sync.async_in* \
  *u_read_sync.async_in*}] -format end -digits 2
section "port side, worst path into the output register (correction)"
report_checks -path_delay max -through [get_pins -of_objects [get_cells -hierarchical \
  *syndrome_held*] -filter "direction == output"] -to [get_cells -hierarchical *u_output*] \
  -format full -digits 2
section "port side, worst register path into the output register (select and correction)"
report_checks -path_delay max -from [all_registers -clock m_clk -edge_triggered] \
  -to [get_cells -hierarchical *u_output*] -format end -digits 2
section "port side, worst path into the syndrome registers"
report_checks -path_delay max -to [get_cells -hierarchical *syndrome_held*] -format end -digits 2
set port_registers [all_registers -clock m_clk -edge_triggered]
set core_registers [all_registers -clock clk -edge_triggered]
section "port side, m_axis outputs from the output register and the port state (40% budget)"
report_checks -path_delay max -from $port_registers -to $port_outputs -format full -digits 2
section "port side, m_tready and m_rst_n"
report_checks -path_delay max -from [get_ports m_tready] -format full -digits 2
report_checks -path_delay max -from [get_ports m_rst_n] -to $port_registers -format end -digits 2
report_checks -path_delay max -from [get_ports m_rst_n] -to $port_outputs -format end -digits 2
section "core side at 80 MHz, between registers"
report_checks -path_delay max -from $core_registers -to $core_registers -format full -digits 2
section "core side inputs and outputs"
report_checks -path_delay max -from $core_inputs -to $core_registers -format end -digits 2
report_checks -path_delay max -from $core_registers -to $core_outputs -format end -digits 2
report_checks -path_delay max -from $core_inputs -to $core_outputs -format end -digits 2
section "into first synchronizer stages"
report_checks -path_delay max -to $first_stages -format end -digits 2
section "worst slack per clock"
report_worst_slack -max -digits 2
report_tns -digits 2
