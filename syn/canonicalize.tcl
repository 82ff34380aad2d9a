# Units under their plain module names, so each one can be kept and laid out on its own
foreach module [tee -q -s result.string select -list-mod *] {
  if {[regexp {^(um_[a-z0-9_]+)\$um_link\.u_[a-z0-9_]+$} $module -> base]} {
    yosys rename $module $base
    yosys chtype -map $module $base um_link
  }
}
