# per-corner slacks and routing state of the final layout, for pnr_report.py

set out [open $::env(REPORTS_DIR)/6_signoff.rpt w]

foreach corner $::env(CORNERS) {
  foreach {check side} {setup -max hold -min} {
    set worst [worst_slack $side -corner $corner]
    set total [total_negative_slack $side -corner $corner]
    puts $out [format "%s %s worst %.2f total %.2f" $check $corner $worst $total]
  }
}

# A net that joins two or more pins and has no routed wire is counted as
# unrouted. Power nets are left to the PDN.
set unrouted 0
set routed 0
foreach net [[ord::get_db_block] getNets] {
  if {[$net getSigType] ni {SIGNAL CLOCK RESET}} {
    continue
  }
  if {[$net getITermCount] + [$net getBTermCount] < 2} {
    continue
  }
  if {[$net getWire] eq "NULL"} {
    incr unrouted
  } else {
    incr routed
  }
}
puts $out "nets routed $routed unrouted $unrouted"

set block [ord::get_db_block]
set core_cells 0
set core_area 0.0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if {[$master isFiller] || [$master getType] in {CORE_WELLTAP ENDCAP ENDCAP_PRE ENDCAP_POST}} {
    continue
  }
  incr core_cells
  set core_area [expr {$core_area + [$block dbuAreaToMicrons [$master getArea]]}]
}
set die [$block getDieArea]
puts $out [format "cells %d area %.1f die %.1f %.1f" $core_cells $core_area \
  [$block dbuToMicrons [$die dx]] [$block dbuToMicrons [$die dy]]]
close $out
