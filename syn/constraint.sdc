# Nagoya-BF core clock, one domain at 96 MHz
set clk_period 10.417
create_clock -name core_clock -period $clk_period [get_ports clk_i]
set_clock_uncertainty 0.25 [get_clocks core_clock]

# Port budgets
# The logic outside the block gets at most a third of the period on either
# side. The minimum delays stand for the shortest path outside. A unit laid
# out alone gets the same budgets on the ports that join it to its neighbours.
set inputs [delete_from_list [all_inputs] [get_ports clk_i]]
set_input_delay  -max 3.5 -clock core_clock $inputs
set_input_delay  -min 0.3 -clock core_clock $inputs
set_output_delay -max 3.5 -clock core_clock [all_outputs]
set_output_delay -min 0.3 -clock core_clock [all_outputs]

# Reset exception
# At the top the pin only feeds the asynchronous reset of the two-flop
# synchronizer, whose release is retimed inside the block, so no path from it
# is timed. Inside a unit rst_ni is that synchronized reset and stays timed.
if {[current_design] eq "nbf_top"} {
  set_false_path -from [get_ports rst_ni]
}
