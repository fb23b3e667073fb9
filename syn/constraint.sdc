set clk_period 2222

# CLOCK
create_clock -name clk -period $clk_period [get_ports clk]

# REFERENCE REGISTER
# Every unit is laid out alone on its own clock tree, so port delays are
# given against the clock at one flop of the unit rather than the ideal edge,
# and the unit's insertion delay cancels. The chip's tree must clock the
# reference flops of all units within clock_skew of each other. The reference
# is the first flop cell by name in the synthesized netlist, whose names the
# later steps keep.
set reference_pins {}
foreach pin [all_registers -edge_triggered -clock_pins] {
  if {[string match DFF* [get_property [get_cells -of_objects $pin] ref_name]]} {
    lappend reference_pins [get_full_name $pin]
  }
}
if {[llength $reference_pins] == 0} {
  error "no flop to serve as the port reference"
}
set reference_pin [get_pins [lindex [lsort $reference_pins] 0]]

# PORT BUDGETS
# An output holds its old value for clock_skew after the reference edge, so
# a receiving flop clocked up to clock_skew later still sees it. An input
# may therefore change on the reference edge itself, with no credit for
# clock-to-Q or wire.
set clock_skew [expr {round(0.025 * $clk_period)}]
set input_delay_max [expr {round(0.30 * $clk_period)}]
set input_delay_min 0
set output_delay_max [expr {round(0.30 * $clk_period)}]
set output_delay_min [expr {-$clock_skew}]

set data_inputs [all_inputs -no_clocks]

set_input_delay -max $input_delay_max -clock clk -reference_pin $reference_pin $data_inputs
set_input_delay -min $input_delay_min -clock clk -reference_pin $reference_pin $data_inputs
set_output_delay -max $output_delay_max -clock clk -reference_pin $reference_pin [all_outputs]
set_output_delay -min $output_delay_min -clock clk -reference_pin $reference_pin [all_outputs]

# EXCEPTIONS

# The board reset is asserted and released with no relation to clk and only
# reaches the reset synchronizer, whose flops absorb a release that lands
# inside the recovery window. Recovery and removal are therefore not timed from
# that port. In every other unit rst_n is the synchronized reset and stays timed.
set board_reset_ports {bdl_top rst_n bdl_reset_sync rst_async_n}
set board_reset_design [current_design]
if {[dict exists $board_reset_ports $board_reset_design]} {
  set board_reset [get_ports -quiet [dict get $board_reset_ports $board_reset_design]]
  if {[llength $board_reset] == 0} {
    error "board reset port of $board_reset_design not found"
  }
  set_false_path -from $board_reset
}
