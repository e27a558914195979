# Sub-array macros of the data controller in columns of eight. Each bank takes eight columns.
# Macro pins sit on one long edge, so columns are paired pins to pins around a channel that
# carries the bank buses, the 2:1 port selects and the read select of the pair's 16 sub-arrays,
# and back to back between channels. Consecutive sub-arrays face each other across the channel,
# because the first gates of the read select join neighbouring sub-arrays.
# A channel of 18 um keeps rows of 14 um between the 2 um row halos, so they still get taps.
# A middle channel of 48 um splits each column in two for the bank registers, the group selects
# and the read return. With 24 um the global route still overflowed around the bank registers.
# The macros of a column stand 0.96 um apart, because the lowest signal pin lies 0.048 um above
# the macro's edge, and a macro right below it left its wire too little room on M4. The gap and
# the middle channel are multiples of the M4 pitch, so the pins stay on the tracks. Columns that
# stand back to back keep two M4 tracks between them, as in the other column floorplans.
set macro_width 16.72
set macro_height 84.0
set stack_gap 0.96
set back_gap 0.096
set channel 18.0
set middle 48.0
set margin 10.0
set rows 8
set columns_per_bank 8

set block [ord::get_db_block]
set core [$block getCoreArea]
set microns [$block getDbUnitsPerMicron]
set core_x [expr {double([$core xMin]) / $microns + $margin}]
set core_y [expr {double([$core yMin]) / $microns + $margin}]
set pair_pitch [expr {2 * $macro_width + $channel + $back_gap}]

set placed 0
foreach inst [$block getInsts] {
  if {![[$inst getMaster] isBlock]} {
    continue
  }
  set name [$inst getName]
  if {![regexp {g_bank\\?\[(\d+)\\?\]\.u_bank\.g_sub\\?\[(\d+)\\?\]} $name -> bank sub]} {
    puts "data controller placement: $name is no sub-array macro"
    exit 1
  }

  # POSITION
  set pair_index [expr {$sub % (2 * $rows)}]
  set column [expr {$bank * $columns_per_bank + 2 * ($sub / (2 * $rows)) + $pair_index % 2}]
  set row [expr {$pair_index / 2}]
  set pair [expr {$column / 2}]
  if {$column % 2 == 0} {
    set x [expr {$core_x + $pair * $pair_pitch}]
    set orientation MY
  } else {
    set x [expr {$core_x + $pair * $pair_pitch + $macro_width + $channel}]
    set orientation R0
  }
  set y [expr {$core_y + $row * ($macro_height + $stack_gap)}]
  if {$row >= $rows / 2} {
    set y [expr {$y + $middle}]
  }

  place_macro -macro_name $name -location [list $x $y] -orientation $orientation
  $inst setPlacementStatus FIRM
  incr placed
}
puts "data controller placement: $placed macros placed"
