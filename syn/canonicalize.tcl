# Units under their plain module names, so each one can be kept and laid out on its own
foreach module [tee -q -s result.string select -list-mod *] {
  if {[regexp {^(um_[a-z0-9_]+)\$um_link\.u_[a-z0-9_]+$} $module -> base]} {
    yosys rename $module $base
    yosys chtype -map $module $base um_link
  }
}

# Copies that must stay apart
# slang drops the keep attribute of a process, and without it synthesis merges the three
# copies of a vote register, or the per-unit reset flops, back into one flop. Their processes
# become flops here so that the flops themselves can carry keep. The same holds for every
# synchronizer, which carries the copies across, and for the copies of the message-port
# crossings: the pointers of a crossing FIFO, the phases of a port flush, the egress port
# state, and the ingress crossing's session and port reset.
foreach module [tee -q -s result.string select -list-mod *] {
  if {[regexp {^um_(vote_reg|reset_tree|sync)} $module]} {
    yosys proc $module
    yosys setattr -set keep 1 $module/t:\$dff $module/t:\$sdff
  } elseif {[regexp {^um_async_fifo} $module]} {
    # Only the pointer copies, so that unused storage bits can still go
    yosys proc $module
    yosys setattr -set keep 1 $module/w:write_copy $module/w:read_copy %u %ci1:+\$dff\[Q\] \
      $module/t:\$dff %i
  } elseif {[regexp {^um_port_flush} $module]} {
    yosys proc $module
    yosys setattr -set keep 1 $module/w:core_copy $module/w:port_copy %u %ci1:+\$dff\[Q\] \
      $module/t:\$dff %i
  } elseif {[regexp {^um_egress_port} $module]} {
    yosys proc $module
    yosys setattr -set keep 1 $module/w:state_copy %ci1:+\$dff\[Q\] $module/t:\$dff %i
  } elseif {[regexp {^um_ingress_crossing} $module]} {
    yosys proc $module
    yosys setattr -set keep 1 $module/w:session_copy $module/w:port_reset_copy %u \
      %ci1:+\$dff\[Q\] $module/t:\$dff %i
  }
}
