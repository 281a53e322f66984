# The line_queue proof at the smallest line timing where triggers, retirements, empty lines and
# cuts still meet: GAP = 2, LAG = 7, MAX_LEN = 6 and a queue of 4 entries, with the harness,
# line control and cut points of line_queue. It shows that the queue never holds more than
# 2 + floor((LAG - GAP + 2) / (GAP + 1)) = 4 entries, the bound derived as the 30 of the
# product is, and that every queued line leaves as its record by w0 + L + LAG + 2 (the second
# record of a split entry one period later), so every trigger and retirement has its record
# within LAG + MAX_LEN + 3 = 16 periods.
#
# A trigger at w1 makes the line of w0 empty when w1 - w0 <= GAP and cuts it while
# w1 - w0 < L + GAP. The line's swap is decided at the tick of w0 + LAG - GAP - 1, it runs in
# line timing from the end of its swap period and computes from w0 + LAG. Hence:
#   GAP = 2      the trigger's quiet counter is clog2(GAP) bits wide, so GAP = 1 does not build.
#   LAG = 7      the last trigger that makes a line empty (w0 + GAP) must come before the tick
#                that decides its swap, which needs LAG >= 2 GAP + 2 = 6. At LAG = 5 a bounded
#                run of this harness fails in 13 steps: the line is made empty in the tick of
#                its swap, and line timing runs a line that the queue has closed. LAG = 7 also
#                leaves one period (w0 + 3) in which a trigger cuts a line before that tick.
#   MAX_LEN = 6  a cut while the line computes needs w1 >= w0 + LAG, so L >= LAG - GAP + 1.
#                Shorter lines are cut at their swap tick (L >= 3), in their swap period (4)
#                or in line timing before they compute (5).
#   depth 4      the smallest power of two that holds the bound of 4.
# One-off cover runs of the harness at these values (bitwuzla, up to 40 steps) reached the
# queue at its bound of 4, a split record of a cut entry with a retired and an empty run, cuts
# before and at the swap tick and of a line running in line timing, also while it computes,
# empty lines folded into the entry before them and in an entry of their own, and retirements
# joined to a run and in an entry of their own.
#
# Unbounded proof by induction (depth 1) with the helper invariants of nbf_line_queue_check.
# It took 26 s on a machine with a load of about 10.
[options]
mode prove
depth 1

[engines]
smtbmc bitwuzla

[script]
read_slang -D SYNTHESIS -G LAG=7 -G GAP=2 -G MAX_LEN=6 -G QUEUE_DEPTH=4 nbf_pkg.sv nbf_rst_retime.sv nbf_line_trigger.sv nbf_line_records.sv nbf_line_window.sv nbf_line_timing.sv nbf_line_fetch.sv nbf_line_ctrl.sv nbf_line_queue_check.sv --top nbf_line_queue_check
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
