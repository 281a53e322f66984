# Line control at product size with 16 channels: every trigger and every retirement is covered
# by exactly one end-of-line record, in line order, for any inputs. The outputs of line timing
# and the window unit are cut and left free, which only widens what is checked. The queue is
# assumed to hold at most 30 entries, which line_queue is written to prove with the real line
# timing and write index (still undecided). The time from trigger to record is left to
# line_queue too. Unbounded proof by induction with the helper invariants of nbf_line_check.
#
# The induction step is split by queue slot among line_records_0 to line_records_3, which run
# side by side. This one checks the invariants of queue slots 0 to 7 and those of the record
# stage and the empty queue. Each of the four assumes that all invariants of the four held in
# the cycle before, so they prove the invariants together and only when all four pass (see
# nbf_line_check). The properties, the assumption on the queue and the cut points are those of
# the single proof line_records that they replace, which took 432 s on a quiet machine and
# 1,541 s in make formal. Each quarter takes under 3 minutes on a machine with a load of 12
# (308 s of CPU for the four).
#
# The script runs the steps of prep without its two check passes, which took 30 of the 38 s of
# the front end. Those only report, and make elab runs check -assert on the design.
[options]
mode prove
depth 1

[engines]
smtbmc bitwuzla

[script]
read_slang -D SYNTHESIS -G SLOT_LO=0 -G SLOT_HI=7 -G CHECK_REST=1 nbf_pkg.sv nbf_rst_retime.sv nbf_line_trigger.sv nbf_line_records.sv nbf_line_window.sv nbf_line_timing.sv nbf_line_fetch.sv nbf_line_ctrl.sv nbf_line_check.sv --top nbf_line_check
cutpoint w:u_line_ctrl.window_* w:u_line_ctrl.lt_o w:u_line_ctrl.run_slot w:u_line_ctrl.timing_busy
hierarchy -check -top nbf_line_check
proc
future
opt_expr -keepdc
opt_clean
opt -noff -keepdc
wreduce -keepdc
opt_clean
memory_collect
opt -noff -keepdc -fast
sort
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
nbf_line_check.sv
