# SRAM macro placement in columns with logic on both sides
#
# Every macro keeps orientation R0, so its signal pins face a routing channel
# of UM_MACRO_CHANNEL um below it and its Metal4 supply columns stay vertical
# for the Metal5 straps. Up to eight macros stack in one column in the middle
# of the core. More are split in name order between two columns at one and
# three quarters of the core width. The nets of each channel can then leave
# it at both ends, which halves the tracks that one end needs. The whole
# instance spreads the columns of all its units evenly across the core,
# each unit with its own channel.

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

# One column for up to eight macros, two for more
proc split_column {names} {
  if {[llength $names] <= 8} {
    return [list $names]
  }
  set half [expr {([llength $names] + 1) / 2}]
  return [list [lrange $names 0 [expr {$half - 1}]] [lrange $names $half end]]
}

# The whole instance gives each unit in UM_MACRO_GROUPS (instance name and
# channel in um) its own columns, in the order listed.
set stacks {}
if {[info exists ::env(UM_MACRO_GROUPS)]} {
  set grouped 0
  foreach {unit unit_channel} $::env(UM_MACRO_GROUPS) {
    set names [lsearch -all -inline -glob $macros "$unit/*"]
    if {[llength $names] == 0} {
      error "macro placement: no macros in $unit"
    }
    incr grouped [llength $names]
    foreach column [split_column $names] {
      lappend stacks $column $unit_channel
    }
  }
  if {$grouped != $count} {
    error "macro placement: [expr {$count - $grouped}] macros belong to no group"
  }
} else {
  foreach column [split_column $macros] {
    lappend stacks $column $channel
  }
}

# Column centres at 1/2n, 3/2n ... of the core width
set column_count [expr {[llength $stacks] / 2}]
set index 0
set previous_right $core_left
foreach {names column_channel} $stacks {
  set center [expr {$core_left + (2 * $index + 1) * $core_width / (2.0 * $column_count)}]
  set y [expr {$core_bottom + $column_channel}]
  foreach name $names {
    set master [[$block findInst $name] getMaster]
    set width [ord::dbu_to_microns [$master getWidth]]
    set height [ord::dbu_to_microns [$master getHeight]]
    if {$y + $height > $core_top} {
      error "macro placement: $name does not fit in its column"
    }
    if {$center - $width / 2 < $previous_right} {
      error "macro placement: $name overlaps the column to its left"
    }
    place_macro -macro_name $name -location [list [expr {$center - $width / 2}] $y] \
      -orientation R0
    set y [expr {$y + $height + $column_channel}]
  }
  set previous_right [expr {$center + $width / 2}]
  puts [format "macro placement: column at %.1f um, %d macros, channel %s um" $center \
    [llength $names] $column_channel]
  incr index
}
puts "macro placement: $count macros in $column_count columns"
