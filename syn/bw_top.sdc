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

# Reset is released synchronously by the SoC, so it is timed like any input
set_input_delay -clock clk -max [expr {0.4 * $clk_period}] [get_ports rst_n]
set_input_delay -clock clk -min 20 [get_ports rst_n]
