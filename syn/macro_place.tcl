# Macros are stacked in columns at the left and right core edges with their
# pin edge facing the core, and their pins are set half-way between M5 tracks.
# The router reached pins that lay under an M5 track by a via, whose M4
# enclosure comes within spacing of the macros' own M4 supply straps, so the
# pins must be reached along M4 from the core side.
#
# Where the two outer columns are full, further pairs of columns follow
# inwards. Each new column leaves a channel behind it for the pins of the
# column outside it, and the channel is kept free of cells, because those pins
# must reach M6 there to pass over the new column. The blockage is soft,
# because the rows of the channel keep their tap and end cells, which
# detailed placement refuses under a hard blockage.

set block [ord::get_db_block]
set dbu [$block getDbUnitsPerMicron]
set core [$block getCoreArea]

# pins on M4 tracks, 48 nm pitch, and M5 tracks 12 nm from the die origin
set track_pitch [expr {round(0.048 * $dbu)}]
set m5_offset [expr {round(0.012 * $dbu)}]
set gap [expr {round(6.0 * $dbu)}]
set channel [expr {round(10.0 * $dbu)}]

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

# channel between a full column and the next one on its side
proc block_channel {block core x_low x_high} {
  set blockage [odb::dbBlockage_create $block $x_low [$core yMin] $x_high [$core yMax]]
  $blockage setSoft
  set dbu [$block getDbUnitsPerMicron]
  puts "macro placement: channel from [expr {double($x_low) / $dbu}] to [expr {double($x_high) / $dbu}]"
}

set macros {}
foreach inst [$block getInsts] {
  if {[[$inst getMaster] isBlock]} {
    lappend macros [list [$inst getName] $inst]
  }
}

# back of the current column on each side, and the pin edge of the innermost
# column so far
set left_back [$core xMin]
set right_back [$core xMax]
set left_reach $left_back
set right_reach $right_back

set side left
set y [$core yMin]
foreach entry [lsort -index 0 $macros] {
  set inst [lindex $entry 1]
  set master [$inst getMaster]
  set width [$master getWidth]
  set height [$master getHeight]
  set y [snap_up $y $track_pitch]
  if {$y + $height > [$core yMax]} {
    if {$side eq "left"} {
      set side right
      if {$right_reach < [$core xMax]} {
        set right_back [expr {$right_reach - $channel}]
        block_channel $block $core $right_back $right_reach
      }
    } else {
      set side left
      set left_back [expr {$left_reach + $channel}]
      block_channel $block $core $left_reach $left_back
    }
    set y [snap_up [$core yMin] $track_pitch]
    if {$y + $height > [$core yMax]} {
      error "macro placement: [$inst getName] is taller than the core"
    }
  }

  # the platform macros have their pins on the left edge in R0
  if {$side eq "left"} {
    $inst setOrient MY
    set x [snap_up $left_back $track_pitch]
  } else {
    $inst setOrient R0
    set x [snap_down [expr {$right_back - $width}] $track_pitch]
  }
  $inst setLocation $x $y

  # pins half-way between M5 tracks, moving inwards
  set phase [expr {([pin_center_x $inst] - $m5_offset) % $track_pitch}]
  set shift [expr {($track_pitch / 2 - $phase + $track_pitch) % $track_pitch}]
  if {$side eq "right"} {
    set shift [expr {$shift - $track_pitch}]
  }
  set x [expr {$x + $shift}]
  if {$side eq "left" && $x + $width + $channel > $right_reach
      || $side eq "right" && $x - $channel < $left_reach} {
    error "macro placement: the macros do not fit in the core"
  }
  $inst setLocation $x $y
  $inst setPlacementStatus LOCKED
  puts "macro placement: [$inst getName] [$inst getOrient] at [expr {double($x) / $dbu}] [expr {double($y) / $dbu}]"

  if {$side eq "left"} {
    set left_reach [expr {max($left_reach, $x + $width)}]
  } else {
    set right_reach [expr {min($right_reach, $x)}]
  }
  set y [expr {$y + $height + $gap}]
}
