# Elaboration check of the synthesis build: no latch, loop, undriven or multiply driven net
foreach name {UM_FILELIST UM_TOP UM_SRAM_VERILOG UM_ELAB_DIR} {
  if {![info exists ::env($name)] || $::env($name) eq ""} {
    error "elab: environment variable $name is not set"
  }
}
set filelist $::env(UM_FILELIST)
set top $::env(UM_TOP)
set sram_verilog $::env(UM_SRAM_VERILOG)
set elab_dir $::env(UM_ELAB_DIR)

# SRAM macros as black boxes
foreach macro {RM_IHPSG13_1P_256x64_c2_bm_bist RM_IHPSG13_2P_256x32_c2_bm_bist} {
  set path [file join $sram_verilog $macro.v]
  if {![file exists $path]} {
    error "elab: macro model $path not found"
  }
  yosys read_verilog -lib -DFUNCTIONAL $path
}

# Checkers are simulation-only, so their assertions are dropped here. A unit elaborated alone
# may have interfaces at its top, whose signals become its ports.
yosys read_slang -D UM_SRAM_MACROS --ignore-assertions --allow-toplevel-iface-ports \
  -F $filelist --top $top
yosys hierarchy -check -top $top
yosys proc
yosys flatten
yosys opt_clean

# Latches
yosys tee -q -o $elab_dir/latches.txt select -count t:\$dlatch t:\$adlatch t:\$dlatchsr t:\$sr
set latch_report [read [open $elab_dir/latches.txt]]
if {![regexp {(\d+) objects} $latch_report -> latch_count]} {
  error "elab: could not count latch cells"
}
if {$latch_count != 0} {
  yosys select -list t:\$dlatch t:\$adlatch t:\$dlatchsr t:\$sr
  error "elab: $latch_count latch cells in $top"
}

# Loops, undriven and multiply driven nets
yosys check -assert

# A variable that nothing assigns arrives from read_slang driven by x, which
# check does not see, so we look for x constants on buffers and connections.
yosys write_rtlil $elab_dir/design.il
set cell_type ""
set cell_name ""
set undriven {}
set design [open $elab_dir/design.il]
while {[gets $design line] >= 0} {
  if {[regexp {^\s*cell (\S+) (\S+)} $line -> cell_type cell_name]} {
    continue
  }
  if {$cell_type eq "\$buf" && [regexp {^\s*connect \\A .*'[01xz]*x} $line]} {
    lappend undriven $cell_name
  }
  if {$cell_type eq "" && [regexp {^\s*connect (\S+) .*'[01xz]*x} $line -> wire_name]} {
    lappend undriven $wire_name
  }
  if {$cell_type ne "" && [regexp {^\s*end\s*$} $line]} {
    set cell_type ""
  }
}
close $design
if {[llength $undriven] != 0} {
  yosys log "Nets driven only by x: [join $undriven { }]"
  error "elab: [llength $undriven] nets of $top are driven only by x"
}

yosys tee -q -o $elab_dir/flops.txt select -count t:\$*dff*
yosys tee -q -o $elab_dir/macros.txt select -count t:RM_IHPSG13_*
yosys tee -q -o $elab_dir/cells.txt select -count t:*
set summary {}
foreach {label name} {cells cells.txt flops flops.txt macros macros.txt} {
  set text [read [open $elab_dir/$name]]
  if {![regexp {(\d+) objects} $text -> count]} {
    error "elab: could not count $label"
  }
  lappend summary "$label $count"
}
yosys log "ELAB PASS $top: [join $summary {, }], latches 0, check clean"
