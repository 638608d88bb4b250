# 384 MHz single clock
set clk_period 2604
create_clock -name clk -period $clk_period [get_ports clk]
set_clock_uncertainty 50 [get_clocks clk]

# Every port is launched or captured outside by a register on a clock tree balanced with this one,
# so the ports are timed against a virtual clock that carries that tree's insertion delay. Without
# it the router's propagated clock arrives late at our registers only, and every reset removal check
# fails by the tree's latency. The figure is the lowest insertion delay the clock tree reports in
# the unit layouts, so that removal and hold are not credited with more than the tree gives.
set clk_tree_latency 60
create_clock -name clk_io -period $clk_period
set_clock_latency -source $clk_tree_latency [get_clocks clk_io]
set_clock_uncertainty 50 [get_clocks clk_io]

# I/O budgets: the SoC fabric takes 40 percent of the cycle on each side
set in_ports [delete_from_list [all_inputs] [get_ports {clk rst_n}]]
set_input_delay -clock clk_io -max [expr {0.4 * $clk_period}] $in_ports
set_input_delay -clock clk_io -min 20 $in_ports
set_output_delay -clock clk_io -max [expr {0.4 * $clk_period}] [all_outputs]
set_output_delay -clock clk_io -min -20 [all_outputs]

# The SoC releases reset from the last register of its synchronizer, which drives the port with
# no logic, so the reset takes a quarter of the cycle outside. The rest goes to our reset buffer
# tree, which fans out to every control register and was 97 ps short of recovery at 40 percent.
set_input_delay -clock clk_io -max [expr {0.25 * $clk_period}] [get_ports rst_n]
set_input_delay -clock clk_io -min 20 [get_ports rst_n]
