# SIGN-OFF FIGURES
# One line per figure, read by syn/pnr/report.py: cells, area, macros, the worst setup and hold
# slack at each corner, and the signal nets that have pins to join but no wire.
set block [ord::get_db_block]
set dbu [$block getDbUnitsPerMicron]
set cells 0
set macros 0
set area 0.0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if {[$master isBlock]} {
    incr macros
  } elseif {[$master getType] in {CORE_SPACER CORE_WELLTAP ENDCAP ENDCAP_PRE ENDCAP_POST}} {
    continue
  } else {
    incr cells
  }
  set area [expr {$area + double([$master getWidth]) * [$master getHeight] / $dbu / $dbu}]
}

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

set channel [open [file join $::env(REPORTS_DIR) gctp_signoff.rpt] w]
puts $channel "cells $cells"
puts $channel [format "area_um2 %.1f" $area]
puts $channel "macros $macros"
foreach corner $::env(CORNERS) {
  puts $channel [format "setup_slack_ps %s %.1f" $corner [worst_slack -max -corner $corner]]
  puts $channel [format "hold_slack_ps %s %.1f" $corner [worst_slack -min -corner $corner]]
}
puts $channel "unrouted_nets $unrouted"
close $channel
