# CLOCK
# Times are in picoseconds, the unit of the ASAP7 standard-cell libraries. The
# flow reads the period for ABC from the clk_period line, so its name stays.
set clk_period 2500
create_clock -name clk -period $clk_period [get_ports clk]

# PORT BUDGET
# Every neighbour launches and captures in flops on the same clock tree, and the
# top-level tree balances the leaves of all units. The port delays are therefore
# taken from the clock arrival at one register of this block (the first clock
# pin by name), so after the clock tree is built they follow its insertion delay
# at each corner instead of a fixed latency. Before the tree is built the clocks
# are ideal and the reference adds nothing. The neighbour gets 20 percent of the
# period for clock to output and wire. The minimum input delay is a fast-corner
# clock to output, and the minimum output delay is minus a 10 ps receiver hold
# time.
set input_delay_max [expr {0.2 * $clk_period}]
set input_delay_min 20
set output_delay_max [expr {0.2 * $clk_period}]
set output_delay_min -10

set clock_pin_names {}
foreach pin [all_registers -clock_pins] {
  lappend clock_pin_names [get_full_name $pin]
}
set clock_reference [get_pins [lindex [lsort $clock_pin_names] 0]]

set data_inputs [all_inputs -no_clocks]
set_input_delay -max $input_delay_max -clock clk -reference_pin $clock_reference $data_inputs
set_input_delay -min $input_delay_min -clock clk -reference_pin $clock_reference $data_inputs
set_output_delay -max $output_delay_max -clock clk -reference_pin $clock_reference [all_outputs]
set_output_delay -min $output_delay_min -clock clk -reference_pin $clock_reference [all_outputs]

set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs
set_load 4 [all_outputs]

# RESET
# At the top, rst_n reaches only the asynchronous clear of the two-flop reset
# synchronizer, whose release is resampled on clk, so its timing to clk is not
# checked. A unit built alone gets rst_n from that synchronizer, so there it is
# timed like any other input.
if { $::env(DESIGN_NAME) eq "uaru_top" } {
  set_false_path -from [get_ports rst_n]
}
