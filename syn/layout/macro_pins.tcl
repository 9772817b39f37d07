# Pin access of the RAM macros

# Block the cut layer above each macro's signal pins, over the pins and the
# strip inside the pin edge that the macro's obstruction leaves free. The
# router otherwise drops vias onto a pin or into that strip wherever a track
# of the layer above runs over them. The via's enclosure and minimum-area
# patch then lie within the spacing of the macro's own power rectangles,
# which start 24 nm behind the pin, and of its obstruction, and the router
# cannot always clear that in later iterations. With the cut blocked, every
# pin is reached by a wire on its own layer from outside the macro, along
# the pin's track, so every pin must sit on a track. The macro placer snaps
# the macros so that they do.
set pin_strip_depth 0.1

set block [ord::get_db_block]
set blocked 0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if { ![$master isBlock] } {
    continue
  }

  # Collect the signal pin boxes by layer
  set boxes [dict create]
  foreach iterm [$inst getITerms] {
    if { [$iterm getSigType] in {POWER GROUND} } {
      continue
    }
    set layer_name {}
    foreach mpin [[$iterm getMTerm] getMPins] {
      foreach geometry [$mpin getGeometry] {
        set layer [$geometry getTechLayer]
        if { $layer ne "NULL" && [$layer getType] eq "ROUTING" } {
          set layer_name [$layer getName]
        }
      }
    }
    if { $layer_name eq {} } {
      continue
    }
    set box [$iterm getBBox]
    dict lappend boxes $layer_name [list [$box xMin] [$box yMin] [$box xMax] [$box yMax]]
  }

  # Stop on pins off their tracks, which no wire along a track can reach
  dict for {layer_name pin_boxes} $boxes {
    set layer [[ord::get_db_tech] findLayer $layer_name]
    set grid [$block findTrackGrid $layer]
    if { $grid eq "NULL" } {
      error "macro_pins: no tracks on $layer_name"
    }
    set horizontal [expr { [$layer getDirection] eq "HORIZONTAL" }]
    set coordinates [dict create]
    foreach coordinate [expr { $horizontal ? [$grid getGridY] : [$grid getGridX] }] {
      dict set coordinates $coordinate 1
    }
    set off_track 0
    foreach pin_box $pin_boxes {
      lassign $pin_box left bottom right top
      set centre [expr { $horizontal ? ($bottom + $top) / 2 : ($left + $right) / 2 }]
      if { ![dict exists $coordinates $centre] } {
        incr off_track
      }
    }
    if { $off_track } {
      error "macro_pins: $off_track of [llength $pin_boxes] pins of [$inst getName] are off the\
        $layer_name tracks"
    }
  }

  # Cover each layer's pin column and the strip behind it on the cut above
  set macro_box [$inst getBBox]
  set depth [ord::microns_to_dbu $pin_strip_depth]
  dict for {layer_name pin_boxes} $boxes {
    set cut [[[ord::get_db_tech] findLayer $layer_name] getUpperLayer]
    if { $cut eq "NULL" } {
      continue
    }
    lassign [lindex $pin_boxes 0] x_min y_min x_max y_max
    foreach pin_box $pin_boxes {
      lassign $pin_box left bottom right top
      set x_min [expr { min($x_min, $left) }]
      set y_min [expr { min($y_min, $bottom) }]
      set x_max [expr { max($x_max, $right) }]
      set y_max [expr { max($y_max, $top) }]
    }

    # Widen the column into the macro, away from the edge the pins touch
    if { $x_min == [$macro_box xMin] } {
      set x_max [expr { $x_min + $depth }]
    } elseif { $x_max == [$macro_box xMax] } {
      set x_min [expr { $x_max - $depth }]
    } elseif { $y_min == [$macro_box yMin] } {
      set y_max [expr { $y_min + $depth }]
    } elseif { $y_max == [$macro_box yMax] } {
      set y_min [expr { $y_max - $depth }]
    }
    odb::dbObstruction_create $block $cut $x_min $y_min $x_max $y_max
    incr blocked
  }
}
puts "macro_pins: blocked the cut layer over $blocked pin columns of macros"
