# Line control at product size with 16 channels, with line timing and the window unit: the line
# queue never holds more than 30 entries, and every queued line leaves as its end-of-line record
# by w0 + L + LAG + 2 (the second record of a split entry one period later), for any register
# value, trigger pattern, commit, stop, fetch result and mask input. The bound is not assumed.
# The write index counts as the ingest makes it, and the lock drops only while the block is
# disabled and idle. Whether a swap finds its table good, and the channel flags of the window
# unit, are cut and left free, which only widens what is checked and leaves the table fetch out
# of the proof. Unbounded proof by induction with the helper invariants of
# nbf_line_queue_check, which also tie the registered fetch pick, write index and cut of line
# control to the state they were taken from. The base case passes within seconds. The
# induction step is undecided, since bitwuzla was still running after 28 minutes when the
# 30-minute limit of run.sh stopped it. abc pdr proved 2 of the 705 assertion outputs in 10
# minutes and was stopped. Checked one assertion at a time, with all 51 assumed in the cycle
# before, 42 close within 150 seconds each and none gives a counterexample. The other nine
# are the age and position bounds, which name every queue slot: the ages against the runs, of
# a pending line and of a done line, the queue position, the two neighbour spacings and the
# record age bounds. The record age bound alone was still open after 10 minutes.
[options]
mode prove
depth 1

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
