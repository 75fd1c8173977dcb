# CLOCKS
# Times are in ps, the unit of the ASAP7 cell libraries.
set clk_period 2495
set ref_period 10000
create_clock -name clk -period $clk_period [get_ports clk]
create_clock -name ref_clk -period $ref_period [get_ports ref_clk]

# CLOCK CROSSINGS
# Three paths run from ref_clk to clk, all in the frequency meter, and none runs back:
# - the Gray-coded reference count (ref_gray_reg) into the first flops of u_gray_sync
# - the reset level that the reference counter took (ref_reset_reg) into u_taken_sync
# - the reference reset port ref_rst_n into u_reset_sync
# The Gray bits are held to a core period each, so that their skew stays well inside a reference
# period and every sampled word is a real count or its neighbour. The limit leaves clock latency
# out, and the crossing has no hold check. The two reset levels are single bits and are not timed.
# Any other path between the clocks is timed as if synchronous, so a new crossing shows up in the
# reports instead of passing unseen.
set gray_starts [get_cells -hierarchical -quiet {*ref_gray_reg*}]
set gray_ends [get_cells -hierarchical -quiet {*u_gray_sync?meta_reg*}]
set level_ends [get_cells -hierarchical -quiet {*u_taken_sync?meta_reg* *u_reset_sync?meta_reg*}]
set_max_delay $clk_period -ignore_clock_latency -from $gray_starts -to $gray_ends
set_false_path -hold -from [get_clocks ref_clk] -to $gray_ends
set_false_path -from [get_clocks ref_clk] -to $level_ends

# PORT BUDGETS
# A fifth of the period outside the block for setup, and a short minimum for hold.
set input_max [expr {$clk_period / 5}]
set input_min 50
set output_max [expr {$clk_period / 5}]
set output_min -50

set core_inputs {}
foreach port [all_inputs -no_clocks] {
  if {[get_full_name $port] ne "ref_rst_n"} {
    lappend core_inputs $port
  }
}
set_input_delay -max $input_max -clock clk $core_inputs
set_input_delay -min $input_min -clock clk $core_inputs
set_output_delay -max $output_max -clock clk [all_outputs]
set_output_delay -min $output_min -clock clk [all_outputs]

set_input_delay -max [expr {$ref_period / 5}] -clock ref_clk [get_ports ref_rst_n]
set_input_delay -min $input_min -clock ref_clk [get_ports ref_rst_n]

# ASYNCHRONOUS INPUTS
# Busy and calibration requests come from other crates with no phase relation to clk. Their only
# reader is the first flop of a two-flop synchronizer, so no path from them is timed.
set_false_path -from [get_ports {busy_in[*] cal_req_in[*]}]

# RESETS BEFORE PLACEMENT
# The synchronous resets reach every register from one port each and are buffered only when the
# placed design is repaired. Until then only the data pins are timed: the paths from the reset
# ports are left out here and timed again from the clock tree on (syn/pnr/time_resets.tcl).
set_false_path -from [get_ports {rst_n ref_rst_n}]
