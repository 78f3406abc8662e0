# Macros are stacked in columns at the left and right core edges with their
# pin edge facing the core, and their pins are set half-way between M5 tracks.
# The router reached pins that lay under an M5 track by a via, whose M4
# enclosure comes within spacing of the macros' own M4 supply straps, so the
# pins must be reached along M4 from the core side.

set block [ord::get_db_block]
set dbu [$block getDbUnitsPerMicron]
set core [$block getCoreArea]

# pins on M4 tracks, 48 nm pitch, and M5 tracks 12 nm from the die origin
set track_pitch [expr {round(0.048 * $dbu)}]
set m5_offset [expr {round(0.012 * $dbu)}]
set gap [expr {round(6.0 * $dbu)}]

proc snap_up {value pitch} {
  return [expr {(($value + $pitch - 1) / $pitch) * $pitch}]
}

proc snap_down {value pitch} {
  return [expr {($value / $pitch) * $pitch}]
}

proc pin_center_x {inst} {
  foreach iterm [$inst getITerms] {
    if {[$iterm getSigType] eq "SIGNAL"} {
      set box [$iterm getBBox]
      return [expr {([$box xMin] + [$box xMax]) / 2}]
    }
  }
  error "macro placement: [$inst getName] has no signal pin"
}

set macros {}
foreach inst [$block getInsts] {
  if {[[$inst getMaster] isBlock]} {
    lappend macros [list [$inst getName] $inst]
  }
}

set side left
set y [$core yMin]
foreach entry [lsort -index 0 $macros] {
  set inst [lindex $entry 1]
  set master [$inst getMaster]
  set width [$master getWidth]
  set height [$master getHeight]
  set y [snap_up $y $track_pitch]
  if {$y + $height > [$core yMax]} {
    if {$side eq "right"} {
      error "macro placement: the macros do not fit in two columns"
    }
    set side right
    set y [snap_up [$core yMin] $track_pitch]
  }

  # the platform macros have their pins on the left edge in R0
  if {$side eq "left"} {
    $inst setOrient MY
    set x [snap_up [$core xMin] $track_pitch]
  } else {
    $inst setOrient R0
    set x [snap_down [expr {[$core xMax] - $width}] $track_pitch]
  }
  $inst setLocation $x $y

  # pins half-way between M5 tracks, moving inwards
  set phase [expr {([pin_center_x $inst] - $m5_offset) % $track_pitch}]
  set shift [expr {($track_pitch / 2 - $phase + $track_pitch) % $track_pitch}]
  if {$side eq "right"} {
    set shift [expr {$shift - $track_pitch}]
  }
  set x [expr {$x + $shift}]
  $inst setLocation $x $y
  $inst setPlacementStatus LOCKED
  puts "macro placement: [$inst getName] [$inst getOrient] at [expr {double($x) / $dbu}] [expr {double($y) / $dbu}]"

  set y [expr {$y + $height + $gap}]
}
