`verilator_config

// The IHP SRAM models are read only for their ports in the synthesis build.
// They are PDK files that we do not edit, so their own style warnings are off.
lint_off -file "*/libs.ref/sg13g2_sram/verilog/*"

// The package names every field, code and offset of the documented format and
// register map, and each build uses only part of them.
lint_off -rule UNUSEDPARAM -file "*rtl/um_pkg.sv"

// The lanes start a flit slot on a first beat and take the beats after it by their
// own position counter, so last is read only by their bound checker.
lint_off -rule UNUSEDSIGNAL -file "*rtl/if/um_tx_beat_if.sv" -match "*'last'*"

// Lane numbers per physical lane are kept on the interface for the bound
// checker and the testbench, which compare them with the reversal decision.
lint_off -rule UNUSEDSIGNAL -file "*rtl/if/um_lane_status_if.sv" -match "*'lane_number'*"

// Below another module, the crossings trip VARHIDDEN in Verilator 5.052, which takes a
// function of an instantiated module for one that hides a function of the same name in
// the module above it, although each module has its own scope.
lint_off -rule VARHIDDEN -file "*/lib/um_async_fifo.sv" -match "*'majority'*"
lint_off -rule VARHIDDEN -file "*/ports/um_egress_port.sv" -match "*'gray_step'*"
