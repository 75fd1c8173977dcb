# Times in ps, the unit of the standard-cell libraries.

# CLOCKS
set clk_period 2500
set ref_period 10000
create_clock -name clk -period $clk_period [get_ports clk]

# A unit with the reference clock (the monitors and the blocks above them) has its reference-domain
# flops timed against it. As in the block's constraints, no path between the two clocks is timed.
set ref_clock_ports [get_ports -quiet ref_clk]
if {[llength $ref_clock_ports] > 0} {
  create_clock -name ref_clk -period $ref_period $ref_clock_ports
  set_clock_groups -asynchronous -group [get_clocks clk] -group [get_clocks ref_clk]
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
