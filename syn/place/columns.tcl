# Macros of a controller unit in a band along the bottom of the core, in columns of
# PNR_MACRO_ROWS in the order of their names, so the macros of one array stay together.
# Columns are paired pins to pins around a channel that carries their buses and back to back
# between channels, as in the tag pipeline. The config keeps the ports off the bottom edge and
# off the side edges beside the band, so no port net has to cross a column. A channel of
# 18 um keeps rows of 14 um between the 2 um row halos, so they still get taps.
# Macros are kept apart by two M4 tracks, over the 72 nm that wide M4 needs between the supply
# stripe on one macro's edge and the obstruction of the next.
set channel 18.0
set gap 0.096
set margin 10.0
set rows $::env(PNR_MACRO_ROWS)
set expected $::env(PNR_MACRO_COUNT)

set block [ord::get_db_block]
set core [$block getCoreArea]
set microns [$block getDbUnitsPerMicron]
set core_x [expr {double([$core xMin]) / $microns + $margin}]
set core_y [expr {double([$core yMin]) / $microns + $margin}]

set names {}
foreach inst [$block getInsts] {
  if {[[$inst getMaster] isBlock]} {
    lappend names [$inst getName]
  }
}
set names [lsort -dictionary $names]
if {[llength $names] != $expected} {
  puts "column placement: [llength $names] macros found, $expected expected"
  exit 1
}

# Every macro of one band has the same master.
set master [[$block findInst [lindex $names 0]] getMaster]
set macro_width [expr {double([$master getWidth]) / $microns}]
set macro_height [expr {double([$master getHeight]) / $microns}]
set pair_pitch [expr {2 * $macro_width + $channel + $gap}]
set row_pitch [expr {$macro_height + $gap}]

set slot 0
foreach name $names {
  set inst [$block findInst $name]
  if {[$inst getMaster] ne $master} {
    puts "column placement: $name is no [$master getName]"
    exit 1
  }
  set column [expr {$slot / $rows}]
  set pair [expr {$column / 2}]
  if {$column % 2 == 0} {
    set x [expr {$core_x + $pair * $pair_pitch}]
    set orientation MY
  } else {
    set x [expr {$core_x + $pair * $pair_pitch + $macro_width + $channel}]
    set orientation R0
  }
  set y [expr {$core_y + ($slot % $rows) * $row_pitch}]
  place_macro -macro_name $name -location [list $x $y] -orientation $orientation
  $inst setPlacementStatus FIRM
  incr slot
}
puts "column placement: $slot macros of [$master getName] placed in [expr {($slot + $rows - 1) / $rows}] columns"
