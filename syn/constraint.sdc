set clk_period 2222

# CLOCK
create_clock -name clk -period $clk_period [get_ports clk]

# PORT BUDGETS
# Every unit is laid out alone on its own propagated clock tree, whose
# insertion delay must stay within clock_tree_max. The route report checks
# it. A minimum input delay of 5 % covers clock-to-Q and wire from a
# launching flop whose clock may come as early as the ideal edge. The minimum
# output delay is negative, because the receiving flop's clock may come as
# late as clock_tree_max. The bound is 5 % of the period, because at 10 %
# the hold repair of the bdl_egress outputs reached the buffer limit of the
# flow.
set clock_tree_max [expr {round(0.05 * $clk_period)}]
set input_delay_max [expr {round(0.30 * $clk_period)}]
set input_delay_min [expr {round(0.05 * $clk_period)}]
set output_delay_max [expr {round(0.30 * $clk_period)}]
set output_delay_min [expr {-$clock_tree_max}]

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
