# Via blockages along the pin edges of macros whose supply shapes reach past their obstruction on
# the pin layer. fakeregfile_128x64 has its signal pins on M4 at one long edge, and its M4 supply
# stripes end 0.052 um outside the M4 obstruction, next to the pins. Where the router dropped a via
# onto such a pin, it patched the pin wire to the minimum area towards the inside of the macro, over
# the stripe ends, and left a short or a spacing violation at nearly every pin. With no via on the
# cut layers above and below the pin layer within the band, every pin is reached by a wire on its
# own layer that comes in from outside the macro and has the minimum area by itself.
set block [ord::get_db_block]
set tech [ord::get_db_tech]
set blockages 0
set macros 0

proc inside_any {rect boxes} {
  lassign $rect x1 y1 x2 y2
  foreach box $boxes {
    lassign $box bx1 by1 bx2 by2
    if {$x1 >= $bx1 && $y1 >= $by1 && $x2 <= $bx2 && $y2 <= $by2} {
      return 1
    }
  }
  return 0
}

foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if {![$master isBlock]} {
    continue
  }
  set width [$master getWidth]
  set height [$master getHeight]

  # SHAPES BY LAYER
  # Coordinates of the master, in database units.
  set pins [dict create]
  set supplies [dict create]
  set obstructions [dict create]
  foreach mterm [$master getMTerms] {
    set supply [expr {[$mterm getSigType] in {POWER GROUND}}]
    foreach mpin [$mterm getMPins] {
      foreach box [$mpin getGeometry] {
        set layer [$box getTechLayer]
        if {$layer eq "NULL" || [$layer getType] ne "ROUTING"} {
          continue
        }
        set rect [list [$box xMin] [$box yMin] [$box xMax] [$box yMax]]
        if {$supply} {
          dict lappend supplies [$layer getName] $rect
        } else {
          dict lappend pins [$layer getName] $rect
        }
      }
    }
  }
  foreach box [$master getObstructions] {
    set layer [$box getTechLayer]
    if {$layer ne "NULL" && [$layer getType] eq "ROUTING"} {
      dict lappend obstructions [$layer getName] [list [$box xMin] [$box yMin] [$box xMax] [$box yMax]]
    }
  }

  set transform [$inst getTransform]
  set blocked 0
  dict for {layer_name layer_pins} $pins {
    if {![dict exists $supplies $layer_name] || ![dict exists $obstructions $layer_name]} {
      continue
    }
    set layer_obstructions [dict get $obstructions $layer_name]
    set exposed 0
    foreach rect [dict get $supplies $layer_name] {
      if {![inside_any $rect $layer_obstructions]} {
        set exposed 1
        break
      }
    }
    if {!$exposed} {
      continue
    }

    # The band reaches 0.2 um out from the macro, past the 0.083 um that an M4 wire of minimum width
    # needs for the minimum area, and the enclosure of the first via.
    set layer [$tech findLayer $layer_name]
    set reach [expr {int(0.2 * [$block getDbUnitsPerMicron])}]

    # PIN EDGES
    # Extent of the pins along each edge, and the depth of the open strip up to the obstruction.
    set spans [dict create]
    foreach rect $layer_pins {
      lassign $rect x1 y1 x2 y2
      foreach {side touches low high} [list \
          left [expr {$x1 <= 0}] $y1 $y2 right [expr {$x2 >= $width}] $y1 $y2 \
          bottom [expr {$y1 <= 0}] $x1 $x2 top [expr {$y2 >= $height}] $x1 $x2] {
        if {!$touches} {
          continue
        }
        if {[dict exists $spans $side]} {
          lassign [dict get $spans $side] old_low old_high
          set low [expr {min($low, $old_low)}]
          set high [expr {max($high, $old_high)}]
        }
        dict set spans $side [list $low $high]
      }
    }
    set depth [dict create left $width right $width bottom $height top $height]
    foreach rect $layer_obstructions {
      lassign $rect x1 y1 x2 y2
      dict set depth left [expr {min([dict get $depth left], $x1)}]
      dict set depth right [expr {min([dict get $depth right], $width - $x2)}]
      dict set depth bottom [expr {min([dict get $depth bottom], $y1)}]
      dict set depth top [expr {min([dict get $depth top], $height - $y2)}]
    }

    # BLOCKAGES
    set cut_layers {}
    foreach neighbour [list [$layer getUpperLayer] [$layer getLowerLayer]] {
      if {$neighbour ne "NULL" && [$neighbour getType] eq "CUT"} {
        lappend cut_layers $neighbour
      }
    }
    dict for {side span} $spans {
      lassign $span low high
      set low [expr {$low - $reach}]
      set high [expr {$high + $reach}]
      set inner [dict get $depth $side]
      switch $side {
        left { set band [list [expr {-$reach}] $low $inner $high] }
        right { set band [list [expr {$width - $inner}] $low [expr {$width + $reach}] $high] }
        bottom { set band [list $low [expr {-$reach}] $high $inner] }
        top { set band [list $low [expr {$height - $inner}] $high [expr {$height + $reach}]] }
      }
      set rect [odb::Rect]
      $rect init {*}$band
      $transform apply $rect
      foreach cut_layer $cut_layers {
        odb::dbObstruction_create $block $cut_layer [$rect xMin] [$rect yMin] [$rect xMax] [$rect yMax]
        incr blockages
      }
      set blocked 1
    }
  }
  incr macros $blocked
}
puts "macro pin edges: $blockages via blockages along the pin edges of $macros macros"
