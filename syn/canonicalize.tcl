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
# become flops here so that the flops themselves can carry keep.
foreach module [tee -q -s result.string select -list-mod *] {
  if {[regexp {^um_(vote_reg|reset_tree)} $module]} {
    yosys proc $module
    yosys setattr -set keep 1 $module/t:\$dff $module/t:\$sdff
  }
}
