# Times in ps, the unit of the standard-cell libraries.

# CLOCK
set clk_period 2500
create_clock -name clk -period $clk_period [get_ports clk]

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
