# RAM macros by hand, in pairs of columns with a channel between pairs

# Platform grid and tracks, in um
# The first VSS and VDD straps start 0.24 um into the core.
set strap_pitch 5.4
set strap_offset 0.24
set strap_pair_width 0.312
set pin_track_pitch 0.048

set block [ord::get_db_block]
set dbu [$block getDbUnitsPerMicron]
set core [$block getCoreArea]
set core_left [expr {[$core xMin] / double($dbu)}]
set core_bottom [expr {[$core yMin] / double($dbu)}]
set core_width [expr {[$core dx] / double($dbu)}]
set core_height [expr {[$core dy] / double($dbu)}]

# Macros in name order, so that a bank stays together
set macros {}
foreach inst [$block getInsts] {
  if {[[$inst getMaster] getType] eq "BLOCK"} {
    lappend macros [list [$inst getName] $inst]
  }
}
set macros [lsort -dictionary -index 0 $macros]
set count [llength $macros]
if {$count == 0} {
  return
}

set master [[lindex $macros 0 1] getMaster]
set macro_width [expr {[$master getWidth] / double($dbu)}]
set macro_height [expr {[$master getHeight] / double($dbu)}]
foreach entry $macros {
  set other [[lindex $entry 1] getMaster]
  if {[$other getWidth] != [$master getWidth] || [$other getHeight] != [$master getHeight]} {
    error "macro_columns: [lindex $entry 0] is not the size of [$master getName]"
  }
}

# Stack height
# The macros of a column abut, because a gap under twice the row halo leaves
# short rows that the power grid cannot reach and the placer cannot fill. The
# stack pitch is the macro height rounded up to the M4 track pitch, which
# keeps every macro's pins on track. A stack takes at most 60% of the core
# height, so that the rows above and below it can take the logic that does
# not fit in the channels.
set stack_pitch [expr {ceil($macro_height / $pin_track_pitch) * $pin_track_pitch}]
set most_rows [expr {max(1, int(0.6 * $core_height / $stack_pitch))}]
set pairs [expr {int(ceil($count / (2.0 * $most_rows)))}]
set rows [expr {int(ceil($count / (2.0 * $pairs)))}]
set stack_height [expr {($rows - 1) * $stack_pitch + $macro_height}]

# Pair pitch
# A pair is two columns back to back with their pins facing out. The pitch is
# a whole number of strap pitches, so every pair sees the straps at the same
# offset.
set pair_width [expr {2 * $macro_width}]
set pair_pitch [expr {floor($core_width / $pairs / $strap_pitch) * $strap_pitch}]
set channel [expr {$pair_pitch - $pair_width}]
if {$channel - 2 * $::env(MACRO_ROWS_HALO_X) < $strap_pitch} {
  error "macro_columns: $pairs pairs of columns leave a channel of $channel um"
}

# First pair
# The macros are narrow enough to miss a VDD or VSS strap over their M4 power
# pins, so we center a strap pair on the left column. The right column then
# has the next pair over it, also clear of its edges.
set array_width [expr {($pairs - 1) * $pair_pitch + $pair_width}]
set strap_inside [expr {($macro_width - $strap_pair_width) / 2}]
set first [expr {$core_left + ($core_width - $array_width) / 2}]
set steps [expr {round(($first - $core_left - $strap_offset + $strap_inside) / $strap_pitch)}]
set first [expr {$core_left + $strap_offset + $steps * $strap_pitch - $strap_inside}]
set first [expr {round($first / $pin_track_pitch) * $pin_track_pitch}]
set bottom [expr {$core_bottom + ($core_height - $stack_height) / 2}]
set bottom [expr {round($bottom / $pin_track_pitch) * $pin_track_pitch}]

puts [format "macro_columns: %d macros of %s in %d pairs of %d, pair pitch %.2f um,\
  channel %.2f um" $count [$master getName] $pairs $rows $pair_pitch $channel]

# Placement
# A pair is filled up its left column and then its right one.
set index 0
foreach entry $macros {
  set pair [expr {$index / (2 * $rows)}]
  set column [expr {($index / $rows) % 2}]
  set row [expr {$index % $rows}]
  set x [expr {$first + $pair * $pair_pitch + $column * $macro_width}]
  set y [expr {$bottom + $row * $stack_pitch}]
  set orientation [expr {$column == 0 ? "R0" : "MY"}]
  place_macro -macro_name [lindex $entry 0] -location [list $x $y] \
    -orientation $orientation -exact
  incr index
}
