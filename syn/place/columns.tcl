# Macros of a controller unit in a band along the bottom of the core, in columns of
# PNR_MACRO_ROWS in the order of their names, so the macros of one array stay together.
# Columns are paired pins to pins around a channel that carries their buses and back to back
# between channels, as in the tag pipeline. The config keeps the ports off the bottom edge and
# off the side edges beside the band, so no port net has to cross a column. A channel of
# 18 um keeps rows of 14 um between the 2 um row halos, so they still get taps.
set channel 18.0
set margin 10.0
set rows $::env(PNR_MACRO_ROWS)
set expected $::env(PNR_MACRO_COUNT)

# The pin strip of every column starts on a multiple of 144 nm, where the M3 and M5 tracks
# (36 nm and 48 nm pitch, offsets 9 nm and 12 nm) both pass through it. Without this the router
# gave up on the M4 pins of mirrored columns that no vertical track reached.
set pin_grid 0.144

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

# PIN STRIP
set pin_low $macro_width
set pin_high 0.0
foreach mterm [$master getMTerms] {
  if {[$mterm getSigType] ne "SIGNAL"} {
    continue
  }
  foreach mpin [$mterm getMPins] {
    foreach box [$mpin getGeometry] {
      set pin_low [expr {min($pin_low, double([$box xMin]) / $microns)}]
      set pin_high [expr {max($pin_high, double([$box xMax]) / $microns)}]
    }
  }
}

proc snap_up {x offset grid} {
  return [expr {ceil(($x + $offset) / $grid - 1e-6) * $grid - $offset}]
}

# COLUMN POSITIONS
set columns [expr {([llength $names] + $rows - 1) / $rows}]
set cursor $core_x
set column_x {}
for {set column 0} {$column < $columns} {incr column} {
  if {$column % 2 == 0} {
    set x [snap_up $cursor [expr {$macro_width - $pin_high}] $pin_grid]
    set cursor [expr {$x + $macro_width + $channel}]
  } else {
    set x [snap_up $cursor $pin_low $pin_grid]
    set cursor [expr {$x + $macro_width}]
  }
  lappend column_x $x
}

set slot 0
foreach name $names {
  set inst [$block findInst $name]
  if {[$inst getMaster] ne $master} {
    puts "column placement: $name is no [$master getName]"
    exit 1
  }
  set column [expr {$slot / $rows}]
  if {$column % 2 == 0} {
    set orientation MY
  } else {
    set orientation R0
  }
  set y [expr {$core_y + ($slot % $rows) * $macro_height}]
  place_macro -macro_name $name -location [list [lindex $column_x $column] $y] -orientation $orientation
  $inst setPlacementStatus FIRM
  incr slot
}
puts "column placement: $slot macros of [$master getName] placed in $columns columns"
