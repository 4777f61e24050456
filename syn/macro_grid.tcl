# Macro pins on the routing grid

# Layer that holds the macros' signal pins, and the layer above it
set ::macro_pin_layer M4
set ::macro_access_layer M5

# First line and pitch of a layer's tracks along one axis, in database units
proc macro_grid_track {layer axis} {
  set tech_layer [[ord::get_db_tech] findLayer $layer]
  set grid [[ord::get_db_block] findTrackGrid $tech_layer]
  if {$grid == "NULL"} {
    error "macro grid: no $layer tracks"
  }
  if {$axis == "x"} {
    set lines [$grid getGridX]
  } else {
    set lines [$grid getGridY]
  }
  if {[llength $lines] < 2} {
    error "macro grid: fewer than two $layer tracks along $axis"
  }
  set first [lindex $lines 0]
  set pitch [expr {[lindex $lines 1] - $first}]

  # Refuse a grid of several patterns, which one pitch cannot describe
  set last [lindex $lines end]
  if {$last - $first != $pitch * ([llength $lines] - 1)} {
    error "macro grid: $layer tracks along $axis are not evenly spaced"
  }
  return [list $first $pitch]
}

# Distance from a coordinate down to the nearest track below or on it
proc macro_grid_miss {coordinate track} {
  lassign $track first pitch
  return [expr {($coordinate - $first) % $pitch}]
}

# Placed signal pins of an instance as {inner_x y}: the x of the pin edge
# that faces into the macro, and the y of the pin's centre line
proc macro_grid_pins {inst layer} {
  set outline [$inst getBBox]
  set pins {}
  foreach iterm [$inst getITerms] {
    set mterm [$iterm getMTerm]
    if {[$mterm getSigType] != "SIGNAL"} {
      continue
    }
    foreach mpin [$mterm getMPins] {
      foreach shape [$mpin getGeometry] {
        if {[[$shape getTechLayer] getName] != $layer} {
          error "macro grid: pin [$mterm getName] of [$inst getName] has a shape off $layer"
        }
      }
    }
    set box [$iterm getBBox]
    if {[$box xMin] == [$outline xMin]} {
      set inner [$box xMax]
    } elseif {[$box xMax] == [$outline xMax]} {
      set inner [$box xMin]
    } else {
      error "macro grid: pin [$mterm getName] of [$inst getName] is not on a side edge"
    }
    lappend pins [list $inner [expr {([$box yMin] + [$box yMax]) / 2}]]
  }
  return $pins
}

# Misses of one macro's pins: centre lines off M4 tracks, inner edges off
# M5 tracks. Returns the shift that puts the first pin on both, the pin
# count and the counts of pins off each grid.
proc macro_grid_check {inst} {
  set track_y [macro_grid_track $::macro_pin_layer y]
  set track_x [macro_grid_track $::macro_access_layer x]
  if {[lsearch -exact {R0 MX MY R180} [$inst getOrient]] < 0} {
    error "macro grid: [$inst getName] is turned to [$inst getOrient], which puts its pins across their layer"
  }
  set pins [macro_grid_pins $inst $::macro_pin_layer]
  if {[llength $pins] == 0} {
    error "macro grid: [$inst getName] has no signal pin on $::macro_pin_layer"
  }
  set off_y 0
  set off_x 0
  foreach pin $pins {
    lassign $pin x y
    incr off_y [expr {[macro_grid_miss $y $track_y] != 0}]
    incr off_x [expr {[macro_grid_miss $x $track_x] != 0}]
  }

  # Shift to the nearer track, both ways
  lassign [lindex $pins 0] x y
  set shift {}
  foreach miss [list [macro_grid_miss $x $track_x] [macro_grid_miss $y $track_y]] \
    pitch [list [lindex $track_x 1] [lindex $track_y 1]] {
    if {2 * $miss > $pitch} {
      lappend shift [expr {$pitch - $miss}]
    } else {
      lappend shift [expr {-$miss}]
    }
  }
  return [list {*}$shift [llength $pins] $off_x $off_y]
}

# Block macros of the design
proc macro_grid_macros {} {
  set macros {}
  foreach inst [[ord::get_db_block] getInsts] {
    if {[[$inst getMaster] isBlock]} {
      lappend macros $inst
    }
  }
  return $macros
}
