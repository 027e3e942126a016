# Macro origins on the track grid, run after macro placement

# The RAM macros of the kit have their signal pins on M4, 0.024 um wide and
# against one edge of the macro (x 0 to 0.024 in the LEF, at the far edge once
# flipped). M5 runs vertical at a 0.048 um pitch from x = 0.012. Where an M5
# track passes over a pin, the router drops a via on it whose M4 enclosure
# reaches within 0.014 um of the ends of the macro's own M4 supply stripes
# (x = 0.048) and trips the M4 spacing, corner and end-of-line rules. We move
# each macro by less than half a pitch so that every pin centre lies exactly
# half a pitch from the nearest M5 track. The tracks then run just outside the
# pin on either side. The shift is worked out from the placed pins, so flipped
# macros and every macro width get their own origin.
#
# The track just inside the macro is still free to take a via beside the pin,
# and its M4 stub then runs along the stripes (two violations in msg). A V4
# blockage on that track beside each pin leaves the router to reach the pin
# along M4 from outside the macro. The blockage covers only the half of that
# track's via cut away from the pin, which keeps it 0.036 um from a via on the
# track just outside the pin, over the 0.034 um V4 cut spacing. A blockage
# over the whole cut leaves only 0.024 um, under that spacing (567 violations
# in stat, where the router gives up).

set tech [ord::get_db_tech]
set block [ord::get_db_block]
set core [$block getCoreArea]
set micron [$block getDbUnitsPerMicron]

foreach inst [$block getInsts] {
  if {![[$inst getMaster] isBlock]} {
    continue
  }

  set pins {}
  foreach iterm [$inst getITerms] {
    if {[[$iterm getMTerm] getSigType] in {SIGNAL CLOCK}} {
      lappend pins $iterm
    }
  }
  if {[llength $pins] == 0} {
    continue
  }

  # tracks of the layer above the pins
  set layer [[lindex [[lindex [[[lindex $pins 0] getMTerm] getMPins] 0] getGeometry] 0] getTechLayer]
  set upper [$tech findRoutingLayer [expr {[$layer getRoutingLevel] + 1}]]
  if {[$upper getDirection] ne "VERTICAL"} {
    error "macro_grid: [$inst getName] has pins on [$layer getName], under horizontal [$upper getName]"
  }
  set tracks [[$block findTrackGrid $upper] getGridX]
  set origin [lindex $tracks 0]
  set pitch [expr {[lindex $tracks 1] - $origin}]

  # One shift must suit every pin, so pins on two edges of a macro whose
  # width is no whole number of pitches cannot all be kept off the tracks.
  set phases {}
  foreach iterm $pins {
    set box [$iterm getBBox]
    lappend phases [expr {(([$box xMin] + [$box xMax]) / 2 - $origin) % $pitch}]
  }
  set phases [lsort -unique $phases]
  if {[llength $phases] != 1} {
    error "macro_grid: [$inst getName] has pins at [llength $phases] phases to the [$upper getName] tracks"
  }
  set shift [expr {($pitch / 2 - [lindex $phases 0]) % $pitch}]
  if {$shift > $pitch / 2} {
    set shift [expr {$shift - $pitch}]
  }

  # stay inside the core, taking the step the other way if needed
  set box [$inst getBBox]
  if {[$box xMin] + $shift < [$core xMin] || [$box xMax] + $shift > [$core xMax]} {
    set shift [expr {$shift > 0 ? $shift - $pitch : $shift + $pitch}]
  }

  lassign [$inst getLocation] x y
  set x [expr {$x + $shift}]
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

  # via blockage on the inner track beside each pin
  set cut [$layer getUpperLayer]
  set middle [expr {([[$inst getBBox] xMin] + [[$inst getBBox] xMax]) / 2}]
  foreach iterm $pins {
    set box [$iterm getBBox]
    set centre [expr {([$box xMin] + [$box xMax]) / 2}]
    if {$centre < $middle} {
      set left [expr {$centre + $pitch / 2}]
      set right [expr {$left + $pitch / 4}]
    } else {
      set right [expr {$centre - $pitch / 2}]
      set left [expr {$right - $pitch / 4}]
    }
    odb::dbObstruction_create $block $cut $left [$box yMin] $right [$box yMax]
  }

  puts "macro_grid: [$inst getName] $orient moved [expr {double($shift) / $micron}] um, [llength $pins] pins blocked inside"
}
