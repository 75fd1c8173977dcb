# SIGN-OFF FIGURES
# One line per figure, read by syn/pnr/report.py: cells, area, macros, the worst setup and hold
# slack at each corner, the Gray-coded crossing of the frequency meter at each corner, the signal
# nets that have pins to join but no wire, the clock periods, the timing exceptions, the ports
# without a minimum or a maximum delay, the ports that start or end no timed path, and the
# endpoints that no setup or hold check times.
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

# TIMING EXCEPTIONS
# The constraints that the timer holds are written out and read back one command at a time in an
# interpreter that knows no command but list, so each object query leaves a token and each
# command is recorded as it stands. A command that is not a clock, a port delay or a load is taken
# as an exception, and it must match one of the list below exactly, objects included. Each
# exception goes to gctp_exceptions.rpt with its class.
namespace eval census {
  variable objects {}
  variable commands {}
}

proc census::object {query args} {
  variable objects
  set token "object[dict size $objects]"
  dict set objects $token [list $query [lindex $args end]]
  return $token
}

proc census::command {args} {
  variable commands
  lappend commands $args
  return ""
}

# Sorted query:pattern pairs of the objects in a value, and word:text for anything not queried.
# The written constraints query one object by its full name each time.
proc census::objects {value} {
  variable objects
  set pairs {}
  foreach word [regexp -all -inline {\S+} [string map {\{ " " \} " "} $value]] {
    if {[dict exists $objects $word]} {
      lappend pairs [join [dict get $objects $word] :]
    } else {
      lappend pairs "word:$word"
    }
  }
  return [lsort $pairs]
}

# Flags, options with their objects, and plain values of one command
proc census::parse {words} {
  set valued {-from -to -through -rise_from -fall_from -rise_to -fall_to -rise_through
    -fall_through -clock -reference_pin -comment}
  set flags {}
  set options {}
  set values {}
  for {set index 0} {$index < [llength $words]} {incr index} {
    set word [lindex $words $index]
    if {$word in $valued} {
      incr index
      dict lappend options $word [objects [lindex $words $index]]
    } elseif {[string match -* $word] && ![string is double -strict $word]} {
      lappend flags $word
    } else {
      lappend values $word
    }
  }
  return [list [lsort $flags] $options $values]
}

proc census::matches {words expected} {
  lassign $expected command flags options values
  lassign [parse [lrange $words 1 end]] found_flags found_options found_values
  if {[lindex $words 0] ne $command || $found_flags ne [lsort $flags]} {
    return 0
  }
  if {[lsort [dict keys $found_options]] ne [lsort [dict keys $options]]} {
    return 0
  }
  dict for {option pairs} $options {
    if {[llength $pairs] == 0 || [dict get $found_options $option] ne [list $pairs]} {
      return 0
    }
  }
  if {[llength $found_values] != [llength $values]} {
    return 0
  }
  foreach found $found_values value $values {
    if {![string is double -strict $found] || $found != $value} {
      return 0
    }
  }
  return 1
}

proc census::pairs {query objects} {
  set pairs {}
  foreach object $objects {
    lappend pairs "$query:[get_full_name $object]"
  }
  return [lsort $pairs]
}

set clk_period [get_property [get_clocks clk] period]
set level_ends [get_cells -hierarchical -quiet {*u_taken_sync?meta_reg* *u_reset_sync?meta_reg*}]
set async_ports [get_ports -quiet {busy_in[*] cal_req_in[*]}]
set reset_ports [get_ports {rst_n ref_rst_n}]

set listed {}
# The Gray count is held to a core period, with clock latency left out.
dict set listed gray_count_max_delay [list set_max_delay {-ignore_clock_latency} \
  [list -from [census::pairs get_cells $gray_starts] -to [census::pairs get_cells $gray_ends]] \
  [list $clk_period]]
# The Gray count has no hold check.
dict set listed gray_count_hold [list set_false_path {-hold} \
  [list -from {get_clocks:ref_clk} -to [census::pairs get_cells $gray_ends]] {}]
# The reset levels of the frequency meter cross from ref_clk as single bits.
dict set listed reset_levels [list set_false_path {} \
  [list -from {get_clocks:ref_clk} -to [census::pairs get_cells $level_ends]] {}]
# Busy and calibration requests have no phase relation to clk.
dict set listed async_inputs [list set_false_path {} \
  [list -from [census::pairs get_ports $async_ports]] {}]

# The reset ports are false paths only until the clock tree, and must be gone by now.
set reset_paths [list set_false_path {} [list -from [census::pairs get_ports $reset_ports]] {}]

set constraint_commands {current_design create_clock set_propagated_clock set_input_delay
  set_output_delay set_load set_driving_cell set_input_transition set_units}

set sdc_path [file join $::env(REPORTS_DIR) gctp_signoff.sdc]
write_sdc $sdc_path
set stream [open $sdc_path]
set sdc_lines [split [read $stream] "\n"]
close $stream

set reader [interp create -safe]
foreach name [$reader eval {info commands}] {
  if {$name ne "list"} {
    interp hide $reader $name
  }
}
foreach query {get_cells get_pins get_ports get_nets get_clocks get_lib_cells get_lib_pins
               all_inputs all_outputs all_registers all_clocks} {
  interp alias $reader $query {} census::object $query
}
interp alias $reader unknown {} census::command

set exceptions [open [file join $::env(REPORTS_DIR) gctp_exceptions.rpt] w]
set found {}
set other_exceptions 0
set port_delays {}
set statement ""
lappend sdc_lines ""
foreach line $sdc_lines {
  append statement $line "\n"
  if {![info complete $statement]} {
    continue
  }
  set text [string trim $statement]
  set statement ""
  if {$text eq "" || [string index $text 0] eq "#"} {
    continue
  }
  set census::commands {}
  if {[catch {$reader eval $text}] || [llength $census::commands] != 1} {
    puts $exceptions "unreadable [regsub -all {\\?\s+} $text " "]"
    incr other_exceptions
    continue
  }
  set words [lindex $census::commands 0]
  set command [lindex $words 0]
  if {$command in {set_input_delay set_output_delay}} {
    lassign [census::parse [lrange $words 1 end]] flags options values
    set edges [expr {"-rise" in $flags ? "rise" : "-fall" in $flags ? "fall" : "rise fall"}]
    set delays [expr {"-min" in $flags ? "min" : "-max" in $flags ? "max" : "min max"}]
    foreach pair [census::objects [lrange $values 1 end]] {
      if {[regexp {^get_ports:(.*)$} $pair -> port]} {
        foreach edge $edges {
          foreach delay $delays {
            dict set port_delays $command $port $edge $delay 1
          }
        }
      }
    }
  }
  if {$command in $constraint_commands} {
    continue
  }
  set class other
  dict for {label expected} $listed {
    if {$label ni $found && [census::matches $words $expected]} {
      set class $label
      lappend found $label
      break
    }
  }
  if {$class eq "other"} {
    incr other_exceptions
    if {[census::matches $words $reset_paths]} {
      set class reset_paths
    }
  }
  puts $exceptions "$class [regsub -all {\\?\s+} $text " "]"
}
if {[string trim $statement] ne ""} {
  puts $exceptions "unreadable [regsub -all {\\?\s+} $statement " "]"
  incr other_exceptions
}
foreach label [dict keys $listed] {
  if {$label ni $found} {
    puts $exceptions "missing $label"
  }
}
close $exceptions
interp delete $reader
puts $channel "timing_exceptions_listed [llength $found]"
puts $channel "timing_exceptions_other $other_exceptions"

# PORT DELAYS
# Each port other than a clock needs a minimum and a maximum delay on both edges in the written
# constraints.
set clock_ports {}
foreach clock [all_clocks] {
  foreach source [get_property $clock sources] {
    lappend clock_ports [get_full_name $source]
  }
}
foreach {command ports figure} [list set_input_delay [all_inputs] ports_without_input_delay \
                                  set_output_delay [all_outputs] ports_without_output_delay] {
  set missing 0
  foreach port $ports {
    set name [get_full_name $port]
    if {$name in $clock_ports} {
      continue
    }
    foreach edge {rise fall} {
      foreach delay {min max} {
        if {![dict exists $port_delays $command $name $edge $delay]} {
          set missing_delay 1
        }
      }
    }
    if {[info exists missing_delay]} {
      incr missing
      unset missing_delay
    }
  }
  puts $channel "$figure $missing"
}

# UNTIMED PORTS AND ENDPOINTS
# Untimed means an infinite slack. Each one is named in gctp_untimed.rpt with its group.
proc timed {slack} {
  return [expr {[string is double -strict $slack] && abs($slack) < 1e20}]
}

# Names of the startpoints that reach a pin or port, apart from itself
proc startpoints {object} {
  set names {}
  foreach startpoint [get_fanin -to $object -flat -startpoints_only] {
    if {[get_full_name $startpoint] ne [get_full_name $object]} {
      lappend names [get_full_name $startpoint]
    }
  }
  return $names
}

set untimed [open [file join $::env(REPORTS_DIR) gctp_untimed.rpt] w]

# Every input port but a clock must start a timed path at the maximum and the minimum delay, and
# every output port must end one. An input that reaches no check and an output that no startpoint
# reaches have nothing to time and are counted apart.
set async_names [lmap port $async_ports {get_full_name $port}]
foreach group {input,async_inputs input,unused input,other output,constant output,other} {
  set ports_untimed($group) 0
}
foreach port [concat [all_inputs] [all_outputs]] {
  set name [get_full_name $port]
  if {$name in $clock_ports} {
    continue
  }
  set missed {}
  foreach delay {max min} {
    if {![timed [get_property $port slack_$delay]]} {
      lappend missed $delay
    }
  }
  if {[llength $missed] == 0} {
    continue
  }
  if {[get_property $port direction] eq "input"} {
    if {$name in $async_names} {
      set group input,async_inputs
    } elseif {[llength [get_fanout -from $port -flat -endpoints_only]] == 0} {
      set group input,unused
    } else {
      set group input,other
    }
  } elseif {[llength [startpoints $port]] == 0} {
    set group output,constant
  } else {
    set group output,other
  }
  incr ports_untimed($group)
  foreach delay $missed {
    puts $untimed "$delay [lindex [split $group ,] 1] $name"
  }
}
puts $channel "untimed_inputs_deliberate $ports_untimed(input,async_inputs)"
puts $channel "untimed_inputs_other $ports_untimed(input,other)"
puts $channel "untimed_outputs_other $ports_untimed(output,other)"
puts $channel "unused_inputs $ports_untimed(input,unused)"
puts $channel "constant_outputs $ports_untimed(output,constant)"

# An endpoint is a pin with a setup or hold check. Cell outputs that drive nothing, and inputs
# cut off by a tied input, have no check and are left out. The synchronous reset reaches almost
# every flop and would keep one timed whose data paths are all cut, so the paths from the reset
# ports are set aside while the endpoints are judged, and timed again afterwards. An endpoint that
# only the reset ports or constants reach is then untimed by design (reset_only, constant).
set untimed_groups {}
# Busy and calibration requests have no phase relation to clk.
lappend untimed_groups async_inputs {max min} {*u_busy_sync?meta_reg*/D *u_cal_sync?meta_reg*/D}
# The reset levels of the frequency meter cross from ref_clk as single bits.
lappend untimed_groups reset_levels {max min} {*u_taken_sync?meta_reg*/D *u_reset_sync?meta_reg*/D}
# The Gray count has a maximum delay and no hold check.
lappend untimed_groups gray_count {min} {*u_gray_sync?meta_reg*/D}

set reset_names [lmap port $reset_ports {get_full_name $port}]
set_false_path -from $reset_ports
foreach delay {max min} {
  set deliberate($delay) 0
  set other($delay) 0
}
foreach pin [sta::endpoints] {
  if {[sta::Pin_is_top_level_port $pin]} {
    continue
  }
  set checked 0
  foreach edge [get_timing_edges -to $pin] {
    if {[sta::timing_role_is_check [$edge role]]} {
      set checked 1
    }
  }
  if {!$checked} {
    continue
  }
  set name [get_full_name $pin]
  unset -nocomplain starts
  foreach delay {max min} {
    if {[timed [get_property $pin slack_$delay]]} {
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
      if {![info exists starts]} {
        set starts [startpoints $pin]
      }
      if {[llength $starts] == 0} {
        set group constant
      } else {
        set group reset_only
        foreach startpoint $starts {
          if {$startpoint ni $reset_names} {
            set group other
          }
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
unset_path_exceptions -from $reset_ports
close $untimed
puts $channel "untimed_setup_deliberate $deliberate(max)"
puts $channel "untimed_setup_other $other(max)"
puts $channel "untimed_hold_deliberate $deliberate(min)"
puts $channel "untimed_hold_other $other(min)"
close $channel
