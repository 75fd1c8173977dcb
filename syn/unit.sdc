# Times in ps, the unit of the standard-cell libraries.

# CLOCKS
set clk_period 2495
set ref_period 10000
create_clock -name clk -period $clk_period [get_ports clk]

# A unit with the reference clock (the frequency meter and the blocks above it) has its
# reference-domain flops timed against it. Its crossings are constrained as in the block's
# constraints, which give the reasons.
set ref_clock_ports [get_ports -quiet ref_clk]
if {[llength $ref_clock_ports] > 0} {
  create_clock -name ref_clk -period $ref_period $ref_clock_ports

  set gray_starts [get_cells -hierarchical -quiet {*ref_gray_reg*}]
  set gray_ends [get_cells -hierarchical -quiet {*u_gray_sync?meta_reg*}]
  set level_ends [get_cells -hierarchical -quiet {*u_taken_sync?meta_reg* *u_reset_sync?meta_reg*}]
  set_max_delay $clk_period -ignore_clock_latency -from $gray_starts -to $gray_ends
  set_false_path -hold -from [get_clocks ref_clk] -to $gray_ends
  set_false_path -from [get_clocks ref_clk] -to $level_ends
}

# PORT BUDGETS
# A unit alone gets the same budgets as the block's ports, which is pessimistic for ports that
# other units drive from a register.
set input_max [expr {$clk_period / 5}]
set input_min 50
set output_max [expr {$clk_period / 5}]
set output_min -50

set_input_delay -max $input_max -clock clk [all_inputs -no_clocks]
set_input_delay -min $input_min -clock clk [all_inputs -no_clocks]
set_output_delay -max $output_max -clock clk [all_outputs]
set_output_delay -min $output_min -clock clk [all_outputs]

set ref_reset_ports [get_ports -quiet ref_rst_n]
if {[llength $ref_clock_ports] > 0 && [llength $ref_reset_ports] > 0} {
  set_input_delay -max [expr {$ref_period / 5}] -clock ref_clk $ref_reset_ports
  set_input_delay -min $input_min -clock ref_clk $ref_reset_ports
}
