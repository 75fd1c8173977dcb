# Times in ps, the unit of the standard-cell libraries.

# CLOCKS
set clk_period 2500
set ref_period 10000
create_clock -name clk -period $clk_period [get_ports clk]
create_clock -name ref_clk -period $ref_period [get_ports ref_clk]

# The frequency meter passes its count into the core domain through synchronizers and a
# handshake, so no path between the two clocks is timed.
set_clock_groups -asynchronous -group [get_clocks clk] -group [get_clocks ref_clk]

# PORT BUDGETS
# A fifth of the period outside the block, and a short minimum for hold.
set input_max [expr {$clk_period / 5}]
set input_min 50
set output_max [expr {$clk_period / 5}]
set output_min -50

# In the stand-alone build the upstream timing word (s_tw_in_valid, s_tw_in_data) arrives on clk and
# busy_out leaves a flop on clk, so these budgets cover them too.
set_input_delay -max $input_max -clock clk [all_inputs -no_clocks]
set_input_delay -min $input_min -clock clk [all_inputs -no_clocks]
set_output_delay -max $output_max -clock clk [all_outputs]
set_output_delay -min $output_min -clock clk [all_outputs]

set_input_delay -max [expr {$ref_period / 5}] -clock ref_clk [get_ports ref_rst_n]
set_input_delay -min $input_min -clock ref_clk [get_ports ref_rst_n]

# ASYNCHRONOUS INPUTS
# Busy and calibration requests come from other crates with no phase relation to clk. Their only
# reader is the first flop of a two-flop synchronizer, so no path from them is timed.
set_false_path -from [get_ports {busy_in[*] cal_req_in[*]}]
