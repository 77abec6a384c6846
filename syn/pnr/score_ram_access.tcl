set block [ord::get_db_block]
set tech [ord::get_db_tech]

# pins of fakeregfile_128x64 lie on M4 at its x = 0 edge
set ram_master fakeregfile_128x64
set pin_layer M4
set access_layer M5

# Rows are cut one M5 supply pitch in front of the pin edge. Tie cells and
# logic otherwise fill the halo's edge and crowd the vias up from the pins. A
# placement blockage there fails detailed placement on the fixed end caps.
set channel_depth [ord::microns_to_dbu 5.4]

# The M5 track just outside the pin edge is put 21 nm from it. The M4 pad of
# a via there then overlaps the pin, and the next track in, whose pad would
# reach the supply pins, is not needed.
set track_offset [ord::microns_to_dbu 0.021]

set grid [$block findTrackGrid [$tech findLayer $access_layer]]
if {$grid eq "NULL" || [$grid getNumGridPatternsX] != 1} {
  error "no single track pattern on $access_layer"
}
lassign [$grid getGridPatternX 0] track_origin track_count track_pitch

set rams {}
foreach inst [$block getInsts] {
  if {[[$inst getMaster] getName] eq $ram_master} {
    lappend rams $inst
  }
}
if {[llength $rams] == 0} {
  error "no $ram_master in [$block getName]"
}

foreach inst $rams {
  # Mirror a RAM whose pins face left into one whose pins face right, in the same place. Pins on
  # the left edge of an unmirrored RAM kept spacing faults at the pin ends on M4 after routing,
  # where mirrored RAMs routed clean.
  set status [$inst getPlacementStatus]
  lassign [$inst getLocation] x y
  set turned [dict get {R0 MY MX R180 MY MY R180 R180} [$inst getOrient]]
  if {$turned ne [$inst getOrient]} {
    $inst setPlacementStatus PLACED
    $inst setOrient $turned
    $inst setLocation $x $y
    $inst setPlacementStatus $status
  }

  set orientation [$inst getOrient]
  set box [$inst getBBox]
  switch -- $orientation {
    R0 -
    MX {
      set pin_side left
      set edge [$box xMin]
      set track [expr {$edge - $track_offset}]
    }
    MY -
    R180 {
      set pin_side right
      set edge [$box xMax]
      set track [expr {$edge + $track_offset}]
    }
    default {
      error "[$inst getName] is turned $orientation, which puts its pins across the $pin_layer tracks"
    }
  }

  # shift by less than half a track so that the outer track lies at track_offset
  set phase [expr {($track - $track_origin) % $track_pitch}]
  if {$phase > $track_pitch / 2} {
    set shift [expr {$track_pitch - $phase}]
  } else {
    set shift [expr {-$phase}]
  }
  set status [$inst getPlacementStatus]
  $inst setPlacementStatus PLACED
  lassign [$inst getLocation] x y
  $inst setLocation [expr {$x + $shift}] $y
  $inst setPlacementStatus $status
  set box [$inst getBBox]

  # no rows in front of the pin edge
  set y_low [$box yMin]
  set y_high [$box yMax]
  if {$pin_side eq "left"} {
    set x_low [expr {[$box xMin] - $channel_depth}]
    set x_high [$box xMin]
  } else {
    set x_low [$box xMax]
    set x_high [expr {[$box xMax] + $channel_depth}]
  }
  foreach row [$block getRows] {
    set row_box [$row getBBox]
    if {[$row_box yMax] <= $y_low || [$row_box yMin] >= $y_high
        || [$row_box xMax] <= $x_low || [$row_box xMin] >= $x_high} {
      continue
    }
    set name [$row getName]
    set site [$row getSite]
    set orient [$row getOrient]
    set direction [$row getDirection]
    set pitch [$row getSpacing]
    set sites [$row getSiteCount]
    lassign [$row getOrigin] row_x row_y
    set left_sites [expr {max(0, ($x_low - $row_x) / $pitch)}]
    set right_start [expr {max(0, ($x_high - $row_x + $pitch - 1) / $pitch)}]
    odb::dbRow_destroy $row
    if {$left_sites > 0} {
      odb::dbRow_create $block ${name}_left $site $row_x $row_y $orient $direction \
        [expr {min($left_sites, $sites)}] $pitch
    }
    if {$right_start < $sites} {
      odb::dbRow_create $block ${name}_right $site [expr {$row_x + $right_start * $pitch}] $row_y \
        $orient $direction [expr {$sites - $right_start}] $pitch
    }
  }
  puts "[$inst getName]: $orientation, moved [ord::dbu_to_microns $shift] um,\
    no rows from x = [ord::dbu_to_microns $x_low] to [ord::dbu_to_microns $x_high] um"
}
