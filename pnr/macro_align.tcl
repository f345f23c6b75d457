# ==============================================================================
# macro_align.tcl : memory macro pins between vertical tracks
# ==============================================================================

# The memory macros have their signal pins on M4 along one side edge, each
# 24 nm wide. Where an M5 track runs over that edge the router lands vias on
# the pins, and their enclosures come too close to the macro's own M4 supply
# rails, faults that it cannot route away. Every macro is moved along x by
# less than half a track pitch, so that its pins lie midway between two M5
# tracks and are reached along M4 from outside.

set block [ord::get_db_block]
set grid  [$block findTrackGrid [[ord::get_db_tech] findLayer M5]]
lassign [$grid getGridPatternX 0] origin lines pitch

foreach inst [$block getInsts] {
  if {![[$inst getMaster] isBlock]} {
    continue
  }

  # Extent of the signal pins along x
  set low  ""
  set high ""
  foreach iterm [$inst getITerms] {
    if {[[$iterm getMTerm] getSigType] ne "SIGNAL"} {
      continue
    }
    set box [$iterm getBBox]
    if {$low eq ""} {
      set low  [$box xMin]
      set high [$box xMax]
    } elseif {[$box xMin] != $low || [$box xMax] != $high} {
      set low "spread"
      break
    }
  }
  if {$low eq "" || $low eq "spread" || $high - $low >= $pitch} {
    puts "macro_align: [$inst getName] left in place, its pins are not on one edge"
    continue
  }

  # Shift to the nearest position with the pins centred between tracks
  set target [expr {($pitch - ($high - $low)) / 2}]
  set shift  [expr {$target - (($low - $origin) % $pitch)}]
  if {$shift > $pitch / 2} {
    set shift [expr {$shift - $pitch}]
  } elseif {$shift <= -$pitch / 2} {
    set shift [expr {$shift + $pitch}]
  }

  lassign [$inst getLocation] x y
  set status [$inst getPlacementStatus]
  $inst setPlacementStatus PLACED
  $inst setLocation [expr {$x + $shift}] $y
  $inst setPlacementStatus $status
  puts "macro_align: [$inst getName] moved by $shift along x"
}
