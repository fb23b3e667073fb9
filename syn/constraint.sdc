set clk_period 2222

# CLOCK
create_clock -name clk -period $clk_period [get_ports clk]

# PORT BUDGETS
set input_delay_max [expr {round(0.30 * $clk_period)}]
# A neighbouring unit launches every input from a flop on the same clock tree,
# so its clock arrives about one insertion delay after the edge at the port.
# The minimum input delay adds 10 % of the period for that tree to the 5 % for
# clock-to-Q and wire. Only hold checks read it.
set clock_tree_min [expr {round(0.10 * $clk_period)}]
set input_delay_min [expr {round(0.05 * $clk_period) + $clock_tree_min}]
set output_delay_max [expr {round(0.30 * $clk_period)}]
set output_delay_min [expr {round(0.05 * $clk_period)}]

set data_inputs [all_inputs -no_clocks]

set_input_delay -max $input_delay_max -clock clk $data_inputs
set_input_delay -min $input_delay_min -clock clk $data_inputs
set_output_delay -max $output_delay_max -clock clk [all_outputs]
set_output_delay -min $output_delay_min -clock clk [all_outputs]

# EXCEPTIONS

# The board reset rst_n is asserted and released with no relation to clk and
# only reaches the reset synchronizer, whose flops absorb a release that lands
# inside the recovery window. Recovery and removal are therefore not timed from
# this port. In every other unit rst_n is the synchronized reset and stays timed.
if {[current_design] in {bdl_top bdl_reset_sync}} {
  set_false_path -from [get_ports rst_n]
}
