# SRAM macro placement in columns with logic on both sides
#
# Every macro keeps orientation R0, so its signal pins face a routing channel
# of UM_MACRO_CHANNEL um below it and its Metal4 supply columns stay vertical
# for the Metal5 straps. Up to eight macros stack in one column in the middle
# of the core. More are split in name order between two columns at one and
# three quarters of the core width. The nets of each channel can then leave
# it at both ends, which halves the tracks that one end needs.

set block [ord::get_db_block]
set core [$block getCoreArea]
set channel [expr {[info exists ::env(UM_MACRO_CHANNEL)] ? $::env(UM_MACRO_CHANNEL) : 60.0}]
set core_left [ord::dbu_to_microns [$core xMin]]
set core_right [ord::dbu_to_microns [$core xMax]]
set core_bottom [ord::dbu_to_microns [$core yMin]]
set core_top [ord::dbu_to_microns [$core yMax]]
set core_width [expr {$core_right - $core_left}]

set macros {}
foreach inst [$block getInsts] {
  if {[[$inst getMaster] isBlock]} {
    lappend macros [$inst getName]
  }
}
set macros [lsort -dictionary $macros]
set count [llength $macros]
if {$count <= 8} {
  set columns [list 0.5 $macros]
} else {
  set half [expr {($count + 1) / 2}]
  set columns [list 0.25 [lrange $macros 0 [expr {$half - 1}]] 0.75 [lrange $macros $half end]]
}

foreach {fraction names} $columns {
  set center [expr {$core_left + $fraction * $core_width}]
  set y [expr {$core_bottom + $channel}]
  foreach name $names {
    set master [[$block findInst $name] getMaster]
    set width [ord::dbu_to_microns [$master getWidth]]
    set height [ord::dbu_to_microns [$master getHeight]]
    if {$y + $height > $core_top} {
      error "macro placement: $name does not fit in its column"
    }
    place_macro -macro_name $name -location [list [expr {$center - $width / 2}] $y] \
      -orientation R0
    set y [expr {$y + $height + $channel}]
  }
}
puts "macro placement: $count macros, channel $channel um"
