lassign $argv top file_list sdc out_dir threads
set parameters [lrange $argv 5 end]

if {![info exists ::env(FLOW_HOME)]} {
  puts "FLOW_HOME is not set"
  exit 1
}
set lib_dir [file join $::env(FLOW_HOME) platforms asap7 lib NLDM]
file mkdir $out_dir

# FILE LIST
proc read_list {path} {
  set channel [open $path]
  set text [read $channel]
  close $channel
  set files {}
  set includes {}
  set words {}
  foreach line [split $text "\n"] {
    regsub {(//|#).*$} $line {} line
    lappend words {*}$line
  }
  for {set i 0} {$i < [llength $words]} {incr i} {
    set word [lindex $words $i]
    if {$word eq "-f"} {
      incr i
      lassign [read_list [lindex $words $i]] more_files more_includes
      lappend files {*}$more_files
      lappend includes {*}$more_includes
    } elseif {[string match +incdir+* $word]} {
      foreach dir [lrange [split $word +] 2 end] {
        if {$dir ne ""} {
          lappend includes $dir
        }
      }
    } else {
      lappend files $word
    }
  }
  return [list $files $includes]
}

# LIBRARIES
# Cells first: the first library sets the time unit (ps), and the macro libraries are in ns.
foreach name {
  AO_RVT_SS_nldm_211120.lib.gz
  INVBUF_RVT_SS_nldm_220122.lib.gz
  OA_RVT_SS_nldm_211120.lib.gz
  SEQ_RVT_SS_nldm_220123.lib
  SIMPLE_RVT_SS_nldm_211120.lib.gz
} {
  read_liberty [file join $lib_dir asap7sc7p5t_$name]
}
foreach lib [lsort [glob [file join $lib_dir fakeram*.lib]]] {
  read_liberty $lib
}
set_dont_use {*x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*}
set_thread_count $threads

# Registers keep their polarity so that the netlist can be proved against the RTL.
set_design_rules -same_polarity

# The layout's netlist is proved against the RTL, so every register of the RTL keeps a register of
# its own, also where it is constant or equal to another, and the hardest rewrites are left out.
set provable [info exists ::env(SYNTH_STAGES)]
if {$provable} {
  set_keep_registers
}

# A netlist for a proof unit by unit keeps the named modules with the ports of the RTL.
if {[info exists ::env(SYNTH_UNITS)]} {
  set_keep_hierarchy -ports {*}$::env(SYNTH_UNITS)
}

# DESIGN
lassign [read_list $file_list] files includes
set options [list -top $top]
foreach dir $includes {
  lappend options -include $dir
}
foreach parameter $parameters {
  lappend options -parameter $parameter
}
read_rtl {*}$options {*}$files
read_sdc $sdc

# The stages guide the equivalence check of a laid-out netlist, so the layout flow asks for them.
if {$provable} {
  synthesize -provable -stages [file join $out_dir stages]
} else {
  synthesize
}
write_netlist [file join $out_dir netlist.v]

# REPORTS
report_results > [file join $out_dir results.txt]
report_checks -path_count 10 > [file join $out_dir paths.txt]
# every endpoint within 200 ps of the clock, one line each
report_checks -path_count 5000 -slack_max 200 -format end > [file join $out_dir endpoints.txt]
report_cell_usage > [file join $out_dir cells.txt]

# every timed path between two clocks, one line each
set crossings [file join $out_dir crossings.txt]
close [open $crossings w]
foreach launch [all_clocks] {
  foreach capture [all_clocks] {
    if {[get_full_name $launch] ne [get_full_name $capture]} {
      set channel [open $crossings a]
      puts $channel "[get_full_name $launch] to [get_full_name $capture]"
      close $channel
      report_checks -from $launch -to $capture -path_count 5000 -format end >> $crossings
    }
  }
}

set slack [worst_slack]
set cell_count [llength [get_cells *]]
set macro_count [llength [get_cells -filter is_macro==true *]]

set summary [file join $out_dir summary.txt]
set channel [open $summary w]
puts $channel "top $top"
puts $channel "wns_ps [format %.1f [expr {min(0.0, $slack)}]]"
puts $channel "tns_ps [format %.1f [total_negative_slack]]"
puts $channel "worst_slack_ps [format %.1f $slack]"
puts $channel "cells $cell_count"
puts $channel "macros $macro_count"
close $channel

set channel [open $summary]
puts -nonewline [read $channel]
close $channel

# One line for the README: the top, any parameter overrides, and the three figures.
set name $top
if {[llength $parameters] > 0} {
  append name " ([join $parameters {, }])"
}
puts [format "synthesis %s: worst setup slack %.1f ps, %d cells, %d macros" $name $slack \
  $cell_count $macro_count]
