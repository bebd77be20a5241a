# per-corner slacks and routing state of the final layout, for pnr_report.py

set out [open $::env(REPORTS_DIR)/6_signoff.rpt w]

# Slacks are written unrounded, so that a miss of a fraction of a ps still
# reads as negative. With no timed path the worst slack is a huge sentinel.
foreach corner $::env(CORNERS) {
  foreach {check side} {setup -max hold -min} {
    set worst [worst_slack $side -corner $corner]
    set total [total_negative_slack $side -corner $corner]
    puts $out "$check $corner worst $worst total $total"
  }
}

foreach clock [all_clocks] {
  puts $out "clock [get_full_name $clock] period [get_property $clock period]"
}

# Each check lists its ports or pins in a report of its own. It prints
# nothing when it passes, so a count is read only from its warning.
foreach {name option} {unconstrained_endpoints -unconstrained_endpoints inputs_without_delay -no_input_delay
                       outputs_without_delay -no_output_delay unclocked_pins -no_clock} {
  set path $::env(REPORTS_DIR)/6_$name.rpt
  set clean [check_setup -verbose $option > $path]
  set handle [open $path]
  set text [read $handle]
  close $handle
  if {[regexp {There (?:is|are) ([0-9]+) } $text -> count]} {
    puts $out "constraints $name $count"
  } elseif {$clean == 1 && [string trim $text] eq ""} {
    puts $out "constraints $name 0"
  } else {
    puts $out "constraints $name unread: [string map {"\n" " "} [string trim $text]]"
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
