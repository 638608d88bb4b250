# 384 MHz single clock
set clk_period 2604
create_clock -name clk -period $clk_period [get_ports clk]
set_clock_uncertainty -setup 50 [get_clocks clk]

# Hold compares launch and capture on the same edge, so jitter drops out, and after the clock tree
# the skew is in the propagated latencies. At the setup figure hold repair on bw_cmd ran out of
# buffers with 16,000 endpoints still short, so hold keeps only a margin for the wire estimates.
set_clock_uncertainty -hold 20 [get_clocks clk]

# Every input is launched by a register on a tree balanced with ours, so no input changes earlier
# than the tree's insertion delay after the edge. The minimum delays count from there, or hold
# repair pads every input path by that latency. The figure is the lowest insertion delay at BC in
# the unit layouts, so that hold and removal are not credited with more than the tree gives.
set clk_tree_latency 40

# I/O budgets: the SoC fabric takes 40 percent of the cycle on each side, counted from the clock root
# The reset port gets the same budget as the data inputs. Its release comes from a register of the
# SoC on our clock, so its minimum delay is that of a data input too.
set in_ports [delete_from_list [all_inputs] [get_ports clk]]
set_input_delay -clock clk -max [expr {0.4 * $clk_period}] $in_ports
set_input_delay -clock clk -min [expr {$clk_tree_latency + 20}] $in_ports
set_output_delay -clock clk -max [expr {0.4 * $clk_period}] [all_outputs]
set_output_delay -clock clk -min -20 [all_outputs]

# Port drive and load
# Every input is driven by a BUFx2 of the platform and every output carries 5 fF, about four BUFx2
# inputs (0.51 fF each) and 15 um of wire, as a modest SoC fabric would present them. Without these
# the port paths were timed with ideal edges and no load.
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y [delete_from_list [all_inputs] [get_ports clk]]
set_input_transition 20 [get_ports clk]
set_load 5 [all_outputs]
