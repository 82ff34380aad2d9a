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
# become flops here so that the flops themselves can carry keep. The same holds for the
# pointer copies of a crossing FIFO and for every synchronizer, which carry the copies across.
foreach module [tee -q -s result.string select -list-mod *] {
  if {[regexp {^um_(vote_reg|reset_tree|sync)} $module]} {
    yosys proc $module
    yosys setattr -set keep 1 $module/t:\$dff $module/t:\$sdff
  } elseif {[regexp {^um_async_fifo} $module]} {
    # Only the pointer copies, so that unused storage bits can still go
    yosys proc $module
    yosys setattr -set keep 1 $module/w:write_copy $module/w:read_copy %u %ci1:+\$dff\[Q\] \
      $module/t:\$dff %i
  }
}
