# Synthesis-only timing estimate of the egress crossing, outside CI: Yosys maps it with the flow's
# speed script onto the slow-corner library, and syn/egress_sta.tcl times the netlist without wires
foreach name {UM_EGRESS_FILELIST UM_TIMING_DIR FLOW_HOME} {
  if {![info exists ::env($name)] || $::env($name) eq ""} {
    error "egress timing: environment variable $name is not set"
  }
}
set filelist $::env(UM_EGRESS_FILELIST)
set out $::env(UM_TIMING_DIR)
set flow $::env(FLOW_HOME)
set lib $flow/platforms/ihp-sg13g2/lib/sg13g2_stdcell_slow_1p08V_125C.lib
set top um_egress_crossing
yosys -import
set dont_use {}
foreach cell {sg13g2_lgcp_1 sg13g2_sighold sg13g2_slgcp_1 sg13g2_dfrbp_2} {
  lappend dont_use -dont_use $cell
}

yosys read_liberty -overwrite -setattr liberty_cell -lib $lib
yosys read_slang -D SYNTHESIS --keep-hierarchy --compat=vcs --ignore-assertions -F $filelist --top $top
yosys setattr -unset init
yosys hierarchy -check -top $top

# Copies that must stay apart, as make synth keeps them
foreach module [tee -q -s result.string select -list-mod *] {
  if {[regexp {^um_(vote_reg|sync)} $module]} {
    yosys proc $module
    yosys setattr -set keep 1 $module/t:\$dff $module/t:\$sdff
  } elseif {[regexp {^um_async_fifo} $module]} {
    yosys proc $module
    yosys setattr -set keep 1 $module/w:write_copy $module/w:read_copy %u %ci1:+\$dff\[Q\] \
      $module/t:\$dff %i
  } elseif {[regexp {^um_egress_port} $module]} {
    yosys proc $module
    yosys setattr -set keep 1 $module/w:state_copy %ci1:+\$dff\[Q\] $module/t:\$dff %i
  } elseif {[regexp {^um_port_flush} $module]} {
    yosys proc $module
    yosys setattr -set keep 1 $module/w:core_copy $module/w:port_copy %u %ci1:+\$dff\[Q\] \
      $module/t:\$dff %i
  }
}

yosys synth -top $top -flatten -noabc
yosys opt -purge
yosys dfflibmap -liberty $lib {*}$dont_use
yosys opt
yosys setundef -zero

set constr [open $out/abc.constr w]
puts $constr "set_driving_cell sg13g2_buf_4"
puts $constr "set_load 0.01"
close $constr
yosys abc -script $flow/scripts/abc_speed.script -liberty $lib {*}$dont_use \
  -constr $out/abc.constr -D 6250
yosys splitnets
yosys opt_clean -purge
yosys hilomap -singleton -hicell sg13g2_tiehi L_HI -locell sg13g2_tielo L_LO
yosys autoname
yosys tee -o $out/stat.txt stat -liberty $lib
yosys check -assert -mapped
yosys write_verilog -noattr -noexpr -nohex -nodec $out/$top.v
