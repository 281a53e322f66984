# Resizer limit for hold buffers
# A unit laid out alone feeds many registers straight from input ports with
# the 0.3 ns minimum delay (every entry of a FIFO or queue, for example), and
# hold repair needs roughly one buffer per register bit there. That is past
# the resizer's default of 20 % new buffers, so we allow up to 60 %.
rename repair_timing_helper nbf_repair_timing_helper
proc repair_timing_helper {args} {
  nbf_repair_timing_helper {*}$args -max_buffer_percent 60
}
