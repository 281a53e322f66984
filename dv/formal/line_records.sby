# Line control at product size with 16 channels: every trigger and every retirement is covered
# by exactly one end-of-line record, in line order, for any inputs. The outputs of line timing
# and the window unit are cut and left free, which only widens what is checked. The queue is
# assumed to hold at most 30 entries, which line_queue is written to prove with the real line
# timing and write index (still undecided). The time from trigger to record is left to
# line_queue too. Unbounded proof by
# induction with the helper invariants of nbf_line_check. It takes about 12 minutes of solver
# time, and yices did not finish within 15 minutes.
[options]
mode prove
depth 1

[engines]
smtbmc bitwuzla

[script]
read_slang -D SYNTHESIS nbf_pkg.sv nbf_rst_retime.sv nbf_line_trigger.sv nbf_line_records.sv nbf_line_window.sv nbf_line_timing.sv nbf_line_fetch.sv nbf_line_ctrl.sv nbf_line_check.sv --top nbf_line_check
cutpoint w:u_line_ctrl.window_* w:u_line_ctrl.lt_o w:u_line_ctrl.run_slot w:u_line_ctrl.timing_busy
prep -top nbf_line_check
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
