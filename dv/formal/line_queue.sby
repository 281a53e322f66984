# Line control at product size with 16 channels, with line timing and the window unit: the line
# queue never holds more than 30 entries, and every queued line leaves as its record by
# w0 + L + LAG + 2 (the second record of a split entry one period later), for any register
# value, trigger pattern, commit, stop, fetch result and mask input. The bound is not assumed.
# The write index counts as the ingest makes it, and the lock drops only while the block is
# disabled and idle. Whether a swap finds its table good, and the channel flags of the window
# unit, are cut and left free, which only widens what is checked and leaves the table fetch out
# of the proof. Unbounded proof by induction with the helper invariants of
# nbf_line_queue_check, which also tie the registered fetch pick, write index, cut, copies of
# the newest triggered line's w0 and length, and the registered swap test of every entry to
# the state they were taken from. The harness takes LAG, GAP, MAX_LEN and the queue depth as
# parameters, at the product values here; line_queue_small proves it at small values.
#
# The base case passes within seconds. The induction step is undecided. Without the helper
# invariants of the cut copies and swap tests it failed after about 2 minutes at the neighbour
# bound on age and length (b7d7ac2). With them, bitwuzla was still running after 42 minutes of
# CPU time (76 minutes on a loaded machine, no time limit) and was stopped. The proof is listed
# as a known failure, so we stop it after 10 minutes to keep it from holding a core of make
# formal for the whole half hour. Earlier, checked
# one assertion at a time with all 51 assumed in the cycle before, 42 closed within 150
# seconds each and none gave a counterexample. The other nine are the age and position bounds,
# which name every queue slot.
[options]
mode prove
depth 1
timeout 600

[engines]
smtbmc bitwuzla

[script]
read_slang -D SYNTHESIS nbf_pkg.sv nbf_rst_retime.sv nbf_line_trigger.sv nbf_line_records.sv nbf_line_window.sv nbf_line_timing.sv nbf_line_fetch.sv nbf_line_ctrl.sv nbf_line_queue_check.sv --top nbf_line_queue_check
cutpoint w:u_line_ctrl.swap_good w:u_line_ctrl.window_channel_sat w:u_line_ctrl.window_channel_fault w:u_line_ctrl.window_clamped
prep -top nbf_line_queue_check
async2sync

[files]
../../rtl/nbf_pkg.sv
../../rtl/nbf_rst_retime.sv
../../rtl/nbf_assert.svh
../../rtl/nbf_line_trigger.sv
../../rtl/nbf_line_records.sv
../../rtl/nbf_line_window.sv
../../rtl/nbf_line_timing.sv
../../rtl/nbf_line_fetch.sv
../../rtl/nbf_line_ctrl.sv
nbf_line_queue_check.sv
