# Register files sideways to half an M5 pitch off the tracks at their M4 pins
set block [ord::get_db_block]
set tech [ord::get_db_tech]
set grid [$block findTrackGrid [$tech findLayer M5]]
set tracks [$grid getGridX]
set origin [lindex $tracks 0]
set step [expr {[lindex $tracks 1] - $origin}]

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
  set offset [expr {($centre - $origin) % $step}]
  set shift [expr {$step / 2 - $offset}]
  if {$shift == 0} {
    continue
  }
  set status [$inst getPlacementStatus]
  lassign [$inst getLocation] x y
  $inst setPlacementStatus PLACED
  $inst setLocation [expr {$x + $shift}] $y
  $inst setPlacementStatus $status
  puts "macro_pin_grid: [$inst getName] [$inst getOrient] x $x + $shift (pin centre off track $offset of $step)"
}
