# Macro origins on the track grid, run after macro placement

# The RAM macros of the kit have their signal pins on M4, 0.024 um wide and
# against one edge of the macro (x 0 to 0.024 in the LEF, at the far edge once
# flipped). M5 runs vertical at a 0.048 um pitch from x = 0.012. Where an M5
# track passes over a pin, the router drops a via on it whose M4 enclosure
# reaches within 0.014 um of the ends of the macro's own M4 supply stripes
# (x = 0.048) and trips the M4 spacing, corner and end-of-line rules. We move
# each macro by less than half a pitch so that every pin centre lies exactly
# half a pitch from the nearest M5 track. The tracks then run just outside the
# pin on either side, and the pin is reached along M4 from outside the macro.
# The shift is worked out from the placed pins, so flipped macros and every
# macro width get their own origin.

set tech [ord::get_db_tech]
set block [ord::get_db_block]
set core [$block getCoreArea]

foreach inst [$block getInsts] {
  if {![[$inst getMaster] isBlock]} {
    continue
  }

  # pin centres across the tracks of the layer above
  set centres {}
  set upper ""
  foreach iterm [$inst getITerms] {
    if {[[$iterm getMTerm] getSigType] ni {SIGNAL CLOCK}} {
      continue
    }
    set layer [[lindex [[lindex [[$iterm getMTerm] getMPins] 0] getGeometry] 0] getTechLayer]
    set upper [$tech findRoutingLayer [expr {[$layer getRoutingLevel] + 1}]]
    set box [$iterm getBBox]
    if {[$upper getDirection] eq "VERTICAL"} {
      lappend centres [expr {([$box xMin] + [$box xMax]) / 2}]
    } else {
      lappend centres [expr {([$box yMin] + [$box yMax]) / 2}]
    }
  }
  if {$upper eq ""} {
    continue
  }

  set grid [$block findTrackGrid $upper]
  set vertical [expr {[$upper getDirection] eq "VERTICAL"}]
  set tracks [expr {$vertical ? [$grid getGridX] : [$grid getGridY]}]
  set origin [lindex $tracks 0]
  set pitch [expr {[lindex $tracks 1] - $origin}]

  # One shift must suit every pin, so pins on two edges of a macro whose
  # width is no whole number of pitches cannot all be kept off the tracks.
  set phases [lsort -unique [lmap centre $centres {expr {($centre - $origin) % $pitch}}]]
  if {[llength $phases] != 1} {
    error "macro_grid: [$inst getName] has pins at [llength $phases] phases to the [$upper getName] tracks"
  }
  set shift [expr {($pitch / 2 - [lindex $phases 0]) % $pitch}]
  if {$shift > $pitch / 2} {
    set shift [expr {$shift - $pitch}]
  }

  # stay inside the core, taking the step the other way if needed
  lassign [$inst getLocation] x y
  set box [$inst getBBox]
  if {$vertical} {
    if {[$box xMin] + $shift < [$core xMin] || [$box xMax] + $shift > [$core xMax]} {
      set shift [expr {$shift > 0 ? $shift - $pitch : $shift + $pitch}]
    }
    set x [expr {$x + $shift}]
  } else {
    if {[$box yMin] + $shift < [$core yMin] || [$box yMax] + $shift > [$core yMax]} {
      set shift [expr {$shift > 0 ? $shift - $pitch : $shift + $pitch}]
    }
    set y [expr {$y + $shift}]
  }

  set micron [$block getDbUnitsPerMicron]
  set orient [$inst getOrient]
  $inst setPlacementStatus PLACED
  place_macro -macro_name [$inst getName] -location [list [expr {double($x) / $micron}] [expr {double($y) / $micron}]] \
    -orientation $orient -exact -allow_overlap
  $inst setPlacementStatus LOCKED

  # check the result rather than trust the command
  lassign [$inst getLocation] placed_x placed_y
  if {$placed_x != $x || $placed_y != $y || [$inst getOrient] ne $orient} {
    error "macro_grid: [$inst getName] was placed at $placed_x $placed_y [$inst getOrient], not $x $y $orient"
  }
  puts "macro_grid: [$inst getName] $orient moved [expr {double($shift) / $micron}] um to [expr {double($x) / $micron}] [expr {double($y) / $micron}]"
}
