# Nagoya-BF core clock, one domain at 96 MHz
set clk_period 10.417
create_clock -name core_clock -period $clk_period [get_ports clk_i]
set_clock_uncertainty 0.25 [get_clocks core_clock]

set inputs [delete_from_list [all_inputs] [get_ports clk_i]]
set outputs [all_outputs]

# Port drive and load
# Every port faces a neighbour's flop across some wire: an input is driven by
# a drive-2 buffer, and an output drives 20 fF, about four buffer inputs and
# 60 um of wire. Units and block tops take the same figures.
set_driving_cell -lib_cell sg13g2_buf_2 -pin X $inputs
set_load 0.020 $outputs

# Port budgets
# The logic outside gets at most a third of the period on either side. The
# minimum delays stand for the shortest path outside. The layout and
# synthesis configuration says whether this is a block top or a unit laid out
# alone, and an SDC read without it stops here.
set scope $::env(NBF_SDC_SCOPE)

if {$scope eq "block"} {
  set_input_delay  -max 3.5 -clock core_clock $inputs
  set_input_delay  -min 0.3 -clock core_clock $inputs
  set_output_delay -max 3.5 -clock core_clock $outputs
  set_output_delay -min 0.3 -clock core_clock $outputs

  # Reset exception
  # The pin only feeds the two-flop reset synchronizers, which take it on the
  # clock (the transmit pulser reset also at their asynchronous pins) and are
  # retimed inside the block, so no path from it is timed.
  set_false_path -from [get_ports rst_ni]
} elseif {$scope eq "unit"} {
  # Unit laid out alone
  # Its neighbours are registers on the same clock tree, so the budgets are
  # taken from the clock pin of one of its own registers. From the ideal clock
  # the 0.5 ns tree delay would turn into hold buffers on every port-fed
  # register. Inside a unit rst_ni is the synchronized reset and stays timed.
  set reference [lindex [all_registers -clock_pins] 0]
  set_input_delay  -max 3.5 -clock core_clock -reference_pin $reference $inputs
  set_input_delay  -min 0.3 -clock core_clock -reference_pin $reference $inputs
  set_output_delay -max 3.5 -clock core_clock -reference_pin $reference $outputs
  set_output_delay -min 0.3 -clock core_clock -reference_pin $reference $outputs

  # Reset budget
  # rst_ni enters the unit only at the data pin of its retiming flop
  # (nbf_rst_retime), which sits at the entry of the unit, and no other
  # cell of the unit sees it. The inside of the unit is one wire into one flop,
  # so the outside gets two thirds of the period instead of one third: the wire
  # from the synchronizer of the top to the retiming flops of every unit across
  # the die.
  # The setup check of that flop stays timed, and the minimum delay stays.
  set_input_delay  -max 7.0 -clock core_clock -reference_pin $reference [get_ports rst_ni]
} else {
  error "NBF_SDC_SCOPE is '$scope', expected block or unit"
}
