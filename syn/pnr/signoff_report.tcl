# SIGN-OFF FIGURES
# One line per figure, read by syn/pnr/report.py: cells, area, macros, the worst setup and hold
# slack at each corner, the Gray-coded crossing of the frequency meter at each corner, and the
# signal nets that have pins to join but no wire.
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

# GRAY CROSSING
# Only paths under the maximum delay of the constraints count, so a crossing that lost its limit,
# or is timed as if synchronous, shows as missing paths.
set gray_starts [get_cells -hierarchical -quiet {*ref_gray_reg*}]
set gray_ends [get_cells -hierarchical -quiet {*u_gray_sync?meta_reg*}]
foreach corner $::env(CORNERS) {
  set paths 0
  set worst ""
  if {[llength $gray_starts] > 0 && [llength $gray_ends] > 0} {
    foreach path_end [find_timing_paths -from $gray_starts -to $gray_ends -path_delay max \
                        -corner $corner -group_path_count 1000 -endpoint_path_count 1] {
      if {![$path_end is_path_delay] || [$path_end is_unconstrained]} {
        continue
      }
      incr paths
      set slack [sta::time_sta_ui [$path_end slack]]
      if {$worst eq "" || $slack < $worst} {
        set worst $slack
      }
    }
  }
  puts $channel "gray_paths $corner $paths"
  if {$worst ne ""} {
    puts $channel [format "gray_setup_slack_ps %s %.1f" $corner $worst]
  }
}

puts $channel "unrouted_nets $unrouted"
close $channel
