# The register-file macros have their pins on M4 at one edge, 24 nm from
# their own M4 supply rails. A via dropped from M5 onto such a pin lands too
# near those rails, so the pins must be entered along M4 from outside. Every
# macro is moved by less than one M5 pitch to put its pins midway between two
# M5 tracks, and M5 is blocked over those two tracks for the height of the
# macro.
set block [ord::get_db_block]
set m5 [[ord::get_db_tech] findLayer M5]
set grid [$block findTrackGrid $m5]
lassign [$grid getGridPatternX 0] track_origin track_count track_step
set half_step [expr {$track_step / 2}]

foreach inst [$block getInsts] {
  if {![[$inst getMaster] isBlock]} {
    continue
  }

  # first signal pin
  set pin ""
  foreach iterm [$inst getITerms] {
    if {[$iterm getSigType] eq "SIGNAL"} {
      set pin [$iterm getBBox]
      break
    }
  }
  if {$pin eq ""} {
    continue
  }

  # shift that puts the pin centre half a pitch off the tracks
  set pin_x [expr {([$pin xMin] + [$pin xMax]) / 2}]
  set shift [expr {($track_origin + $half_step - $pin_x) % $track_step}]
  if {$shift > $half_step} {
    set shift [expr {$shift - $track_step}]
  }

  # locked by the macro placer, so unlocked for the move
  lassign [$inst getLocation] x y
  set status [$inst getPlacementStatus]
  $inst setPlacementStatus PLACED
  $inst setLocation [expr {$x + $shift}] $y
  $inst setPlacementStatus $status

  # M5 blockage over the two tracks beside the pins
  set pin_x [expr {$pin_x + $shift}]
  set box [$inst getBBox]
  odb::dbObstruction_create $block $m5 \
    [expr {$pin_x - $track_step}] [$box yMin] \
    [expr {$pin_x + $track_step}] [$box yMax]
}
