# 384 MHz single clock
set clk_period 2604
create_clock -name clk -period $clk_period [get_ports clk]
set_clock_uncertainty 50 [get_clocks clk]

# I/O budgets: the SoC fabric takes 40 percent of the cycle on each side
set in_ports [delete_from_list [all_inputs] [get_ports {clk rst_n}]]
set_input_delay -clock clk -max [expr {0.4 * $clk_period}] $in_ports
set_input_delay -clock clk -min 20 $in_ports
set_output_delay -clock clk -max [expr {0.4 * $clk_period}] [all_outputs]
set_output_delay -clock clk -min -20 [all_outputs]

# Reset is released by the last register of the SoC's synchronizer, which is clocked by the same
# tree as ours, so both delays start after the tree's insertion delay. Without that term every
# removal check fails after the clock tree by its latency. The figure is the lowest insertion
# delay at BC in the unit layouts, so that removal is not credited with more than the tree gives.
set reset_tree_latency 40

# That register drives the port with no logic between, so the SoC takes a quarter of the cycle
# and our reset buffer tree, which fans out to every control register, gets the rest.
set_input_delay -clock clk -max [expr {$reset_tree_latency + 0.25 * $clk_period}] [get_ports rst_n]
set_input_delay -clock clk -min [expr {$reset_tree_latency + 20}] [get_ports rst_n]
