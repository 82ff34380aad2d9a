`verilator_config

// Linted alone, um_port_crossings has its two interfaces at the top, where nothing drives
// the inputs of their modports or reads the outputs. These waivers are for that lint only.
lint_off -rule UNDRIVEN -file "*/if/um_port_ingress_if.sv"
lint_off -rule UNUSEDSIGNAL -file "*/if/um_port_ingress_if.sv"
lint_off -rule UNDRIVEN -file "*/if/um_port_egress_if.sv"
lint_off -rule UNUSEDSIGNAL -file "*/if/um_port_egress_if.sv"
