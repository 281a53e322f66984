# 96 MHz core clock, one domain
current_design nbf_top

set clk_period 10.417
create_clock -name core_clock -period $clk_period [get_ports clk_i]
set_clock_uncertainty 0.25 [get_clocks core_clock]

# Port budgets: a third of the period outside the block at most
set data_inputs [delete_from_list [all_inputs] [get_ports {clk_i rst_ni}]]
set_input_delay  -max 3.5 -clock core_clock $data_inputs
set_input_delay  -min 0.3 -clock core_clock $data_inputs
set_output_delay -max 3.5 -clock core_clock [all_outputs]
set_output_delay -min 0.3 -clock core_clock [all_outputs]

# The reset release is synchronized inside the block, so the pin is never timed
set_false_path -from [get_ports rst_ni]
