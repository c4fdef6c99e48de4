# Register files sideways so that no M3 or M5 track crosses their M4 pins
set block [ord::get_db_block]
set tech [ord::get_db_tech]

proc track_grid {block tech layer} {
  set tracks [[$block findTrackGrid [$tech findLayer $layer]] getGridX]
  set origin [lindex $tracks 0]
  return [list $origin [expr {[lindex $tracks 1] - $origin}]]
}

proc track_distance {position grid} {
  lassign $grid origin step
  set offset [expr {($position - $origin) % $step}]
  return [expr {min($offset, $step - $offset)}]
}

proc gcd {a b} {
  while {$b != 0} {
    lassign [list $b [expr {$a % $b}]] a b
  }
  return $a
}

set above [track_grid $block $tech M5]
set below [track_grid $block $tech M3]
set period [expr {[lindex $above 1] * [lindex $below 1] / [gcd [lindex $above 1] [lindex $below 1]]}]

# Macro outlines, to keep a shifted macro clear of its neighbours
set outlines {}
foreach inst [$block getInsts] {
  if {[[$inst getMaster] isBlock]} {
    set box [$inst getBBox]
    dict set outlines [$inst getName] [list [$box xMin] [$box yMin] [$box xMax] [$box yMax]]
  }
}

proc overlaps {name box outlines} {
  lassign $box x0 y0 x1 y1
  dict for {other outline} $outlines {
    if {$other eq $name} {
      continue
    }
    lassign $outline a0 b0 a1 b1
    if {$x0 < $a1 && $a0 < $x1 && $y0 < $b1 && $b0 < $y1} {
      return 1
    }
  }
  return 0
}

# Scores compare part by part, the first that differs decides
proc better {score known} {
  foreach part $score other $known {
    if {$part != $other} {
      return [expr {$part > $other}]
    }
  }
  return 0
}

set core [$block getCoreArea]
foreach inst [$block getInsts] {
  if {![string match fakeregfile_* [[$inst getMaster] getName]]} {
    continue
  }
  set centre ""
  foreach iterm [$inst getITerms] {
    if {[[$iterm getMTerm] getSigType] eq "SIGNAL"} {
      set box [$iterm getBBox]
      set centre [expr {([$box xMin] + [$box xMax]) / 2}]
      break
    }
  }
  if {$centre eq ""} {
    continue
  }

  # Half an M5 pitch off first, which the via above needs, then as far from
  # M3 as that allows. With the pins centred 3 nm or 9 nm from an M3 track
  # the router still broke the spacing rules at every pin.
  set name [$inst getName]
  lassign [dict get $outlines $name] x0 y0 x1 y1
  set best ""
  for {set shift [expr {-$period}]} {$shift <= $period} {incr shift} {
    set position [expr {$centre + $shift}]
    set score [list [track_distance $position $above] [track_distance $position $below] [expr {-abs($shift)}]]
    set moved [list [expr {$x0 + $shift}] $y0 [expr {$x1 + $shift}] $y1]
    if {[lindex $moved 0] < [$core xMin] || [lindex $moved 2] > [$core xMax]} {
      continue
    }
    if {[overlaps $name $moved $outlines]} {
      continue
    }
    if {$best eq "" || [better $score $best_score]} {
      set best $shift
      set best_score $score
    }
  }
  if {$best eq "" || $best == 0} {
    continue
  }

  set status [$inst getPlacementStatus]
  lassign [$inst getLocation] x y
  $inst setPlacementStatus PLACED
  $inst setLocation [expr {$x + $best}] $y
  $inst setPlacementStatus $status
  dict set outlines $name [list [expr {$x0 + $best}] $y0 [expr {$x1 + $best}] $y1]
  lassign $best_score to_above to_below
  puts "macro_pin_tracks: $name [$inst getOrient] x $x + $best (pin centre now $to_above from M5 and $to_below from M3)"
}
