# Tag and free-map macros of the tag pipeline in columns at the left of the core, leaving the
# rest to the pipeline logic. Columns are paired pins to pins around a channel and back to
# back between channels, so no wire runs along an edge that has no pins. A channel of 18 um
# keeps rows of 14 um between the 2 um row halos, so they still get taps.
set macro_width 8.36
set macro_height 33.6
set channel 18.0
set margin 10.0
set per_column 7

set block [ord::get_db_block]
set core [$block getCoreArea]
set microns [$block getDbUnitsPerMicron]
set core_x [expr {double([$core xMin]) / $microns + $margin}]
set core_y [expr {double([$core yMin]) / $microns + $margin}]
set pair_pitch [expr {2 * $macro_width + $channel}]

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
set macros [lsort -integer -index 0 $macros]

set slot 0
foreach entry $macros {
  set inst [lindex $entry 1]
  set column [expr {$slot / $per_column}]
  set pair [expr {$column / 2}]
  if {$column % 2 == 0} {
    set x [expr {$core_x + $pair * $pair_pitch}]
    set orientation MY
  } else {
    set x [expr {$core_x + $pair * $pair_pitch + $macro_width + $channel}]
    set orientation R0
  }
  set y [expr {$core_y + ($slot % $per_column) * $macro_height}]
  place_macro -macro_name [$inst getName] -location [list $x $y] -orientation $orientation
  $inst setPlacementStatus FIRM
  incr slot
}
puts "tag pipeline placement: $slot macros placed"
