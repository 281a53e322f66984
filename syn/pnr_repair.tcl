# Resizer limit for hold buffers
# A unit laid out alone feeds many registers straight from its input ports
# (every bit of every FIFO entry in the stream output, for example), and hold
# repair can need one buffer per register bit there. That can pass the
# resizer's default of 20 % new buffers, so we allow up to 60 %.
rename repair_timing_helper nbf_repair_timing_helper
proc repair_timing_helper {args} {
  nbf_repair_timing_helper {*}$args -max_buffer_percent 60
}
