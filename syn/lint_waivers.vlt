`verilator_config

// The IHP SRAM models are read only for their ports in the synthesis build.
// They are PDK files that we do not edit, so their own style warnings are off.
lint_off -file "*/libs.ref/sg13g2_sram/verilog/*"
