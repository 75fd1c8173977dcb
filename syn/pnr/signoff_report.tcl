# SIGN-OFF FIGURES
# One line per figure, read by syn/pnr/report.py: cells, area, macros, the worst setup and hold
# slack at each corner, the Gray-coded crossing of the frequency meter at each corner, the signal
# nets that have pins to join but no wire, the clock periods, the ports without a minimum or a
# maximum delay, and the endpoints that no setup or hold check times.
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

# CLOCKS
foreach clock [all_clocks] {
  set period [get_property $clock period]
  puts $channel [format "clock_period_ps %s %.1f" [get_full_name $clock] $period]
}

# PORT DELAYS
# The timer names, under a count, each port that lacks a minimum or a maximum delay on either
# edge. A list that does not add up to its count is unreadable.
proc ports_without_delay {option file} {
  set path [file join $::env(REPORTS_DIR) $file]
  check_setup -verbose $option > $path
  set stream [open $path]
  set lines [split [read $stream] "\n"]
  close $stream
  set stated 0
  set ports {}
  foreach line $lines {
    if {[regexp {^Warning: There (?:is|are) (\d+) } $line -> count]} {
      incr stated $count
    } elseif {[regexp {^\s+(\S+)$} $line -> name]} {
      lappend ports $name
    } elseif {[string trim $line] ne ""} {
      return unreadable
    }
  }
  if {[llength $ports] != $stated} {
    return unreadable
  }
  set missing 0
  foreach name $ports {
    if {[llength [get_ports -quiet $name]] != 1} {
      return unreadable
    }
    if {$name ni {clk ref_clk}} {
      incr missing
    }
  }
  return $missing
}
set inputs [ports_without_delay -no_input_delay gctp_input_delays.rpt]
set outputs [ports_without_delay -no_output_delay gctp_output_delays.rpt]
puts $channel "ports_without_input_delay $inputs"
puts $channel "ports_without_output_delay $outputs"

# UNTIMED ENDPOINTS
# An endpoint is a pin with a setup or hold check, or an output port. Cell outputs that drive
# nothing, and inputs cut off by a tied input, have no check and are left out. Untimed means an
# infinite slack, because the timer's own list of unconstrained endpoints misses one that only
# false paths reach. Each is named in gctp_untimed.rpt.
set untimed_groups {}
# Busy and calibration requests have no phase relation to clk.
lappend untimed_groups async_inputs {max min} {*u_busy_sync?meta_reg*/D *u_cal_sync?meta_reg*/D}
# The reset levels of the frequency meter cross from ref_clk as single bits.
lappend untimed_groups reset_levels {max min} {*u_taken_sync?meta_reg*/D *u_reset_sync?meta_reg*/D}
# The Gray count has a maximum delay and no hold check.
lappend untimed_groups gray_count {min} {*u_gray_sync?meta_reg*/D}

set untimed [open [file join $::env(REPORTS_DIR) gctp_untimed.rpt] w]
foreach delay {max min} {
  set deliberate($delay) 0
  set other($delay) 0
}
foreach pin [sta::endpoints] {
  if {[sta::Pin_is_top_level_port $pin]} {
    set checked [expr {[get_property $pin direction] ne "input"}]
  } else {
    set checked 0
    foreach edge [get_timing_edges -to $pin] {
      if {[sta::timing_role_is_check [$edge role]]} {
        set checked 1
      }
    }
  }
  if {!$checked} {
    continue
  }
  set name [get_full_name $pin]
  foreach delay {max min} {
    set slack [get_property $pin slack_$delay]
    if {[string is double -strict $slack] && abs($slack) < 1e20} {
      continue
    }
    set group other
    foreach {label delays patterns} $untimed_groups {
      foreach pattern $patterns {
        if {$delay in $delays && [string match $pattern $name]} {
          set group $label
        }
      }
    }
    if {$group eq "other"} {
      incr other($delay)
    } else {
      incr deliberate($delay)
    }
    puts $untimed "$delay $group $name"
  }
}
close $untimed
puts $channel "untimed_setup_deliberate $deliberate(max)"
puts $channel "untimed_setup_other $other(max)"
puts $channel "untimed_hold_deliberate $deliberate(min)"
puts $channel "untimed_hold_other $other(min)"
close $channel
