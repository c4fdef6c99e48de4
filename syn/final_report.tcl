# Figures of the finished layout for syn/pnr_report.py, one per line

set report [open $::env(REPORTS_DIR)/6_summary.rpt w]
set block [ord::get_db_block]
set dbu [$block getDefUnits]

# Cells and area, fill and taps left out
set cells 0
set area 0.0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if {[$master getType] in {CORE_SPACER CORE_WELLTAP ENDCAP ENDCAP_PRE ENDCAP_POST}} {
    continue
  }
  incr cells
  set area [expr {$area + double([$master getWidth]) * [$master getHeight] / $dbu / $dbu}]
}
puts $report "cells $cells"
puts $report [format "area %.1f" $area]

# Slack of each corner in ps
foreach corner $::env(CORNERS) {
  foreach {check side} {setup -max hold -min} {
    puts $report [format "%s %s worst %.1f total %.1f" $corner $check \
      [worst_slack $side -corner $corner] [total_negative_slack $side -corner $corner]]
  }
}

# Signal nets with two or more pins and no wire
set unrouted 0
foreach net [$block getNets] {
  if {[$net getSigType] in {POWER GROUND}} {
    continue
  }
  if {[llength [$net getITerms]] + [llength [$net getBTerms]] < 2} {
    continue
  }
  if {[$net getWire] eq "NULL"} {
    incr unrouted
  }
}
puts $report "unrouted $unrouted"
close $report
