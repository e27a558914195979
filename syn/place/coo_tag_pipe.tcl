# Tag and free-map macros of the tag pipeline in columns at both sides of the core, with the
# pipeline logic between them. Each side has a pair of columns pins to pins around a channel
# and a third column back to back with the pair, its pins facing the logic. The config keeps
# every port off the side edges and off the top and bottom edges above the columns, so no
# port net has to cross a column. A channel of 18 um keeps rows of 14 um between the 2 um row
# halos, so they still get taps. Macros are kept apart by two M4 tracks, over the 72 nm that wide
# M4 needs between the supply stripe on one macro's edge and the obstruction of the next.
set macro_width 8.36
set macro_height 33.6
set channel 18.0
set gap 0.096
set margin 10.0
set per_column 7
set per_side 20

set block [ord::get_db_block]
set core [$block getCoreArea]
set microns [$block getDbUnitsPerMicron]
set core_left [expr {double([$core xMin]) / $microns + $margin}]
set core_right [expr {double([$core xMax]) / $microns - $margin}]
set core_y [expr {double([$core yMin]) / $microns + $margin}]

# Column positions and orientations, outer pair first. R0 has its pins on the left edge.
set pitch [expr {$macro_width + $channel}]
set columns [list \
  [list $core_left MY] \
  [list [expr {$core_left + $pitch}] R0] \
  [list [expr {$core_left + $pitch + $macro_width + $gap}] MY] \
  [list [expr {$core_right - $macro_width}] R0] \
  [list [expr {$core_right - $macro_width - $pitch}] MY] \
  [list [expr {$core_right - 2 * $macro_width - $pitch - $gap}] R0]]

# Free map first, then the tag array by row group and column, so each row group stays together.
set macros {}
foreach inst [$block getInsts] {
  if {![[$inst getMaster] isBlock]} {
    continue
  }
  set name [$inst getName]
  if {[regexp {u_free_ram\..*g_row\\?\[(\d+)\\?\]} $name -> row]} {
    lappend macros [list [expr {$row * 100}] $inst]
  } elseif {[regexp {u_tag_ram\..*g_row\\?\[(\d+)\\?\]\.g_column\\?\[(\d+)\\?\]} $name -> row column]} {
    lappend macros [list [expr {10000 + $row * 100 + $column}] $inst]
  } else {
    puts "tag pipeline placement: $name is no tag or free-map macro"
    exit 1
  }
}
if {[llength $macros] > 2 * $per_side} {
  puts "tag pipeline placement: [llength $macros] macros found, at most [expr {2 * $per_side}] fit"
  exit 1
}
set macros [lsort -integer -index 0 $macros]

set slot 0
foreach entry $macros {
  set inst [lindex $entry 1]
  set side [expr {$slot / $per_side}]
  set index [expr {$slot % $per_side}]
  lassign [lindex $columns [expr {3 * $side + $index / $per_column}]] x orientation
  set y [expr {$core_y + ($index % $per_column) * ($macro_height + $gap)}]
  place_macro -macro_name [$inst getName] -location [list $x $y] -orientation $orientation
  $inst setPlacementStatus FIRM
  incr slot
}
puts "tag pipeline placement: $slot macros placed"
