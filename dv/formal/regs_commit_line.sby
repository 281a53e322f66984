# Line control's part of a commit that meets a fetch start: no fetch starts in
# the commit cycle. Proved on the real nbf_line_ctrl with every input free.
# The property spans one clock, so k-induction at depth 3 closes it. That the
# delayed start reads table 0 of the new frame is left to the top-level test,
# because it fails induction from unreachable queue states.
[options]
mode prove
depth 3

[engines]
smtbmc boolector

[script]
read_slang -D SYNTHESIS -f rtl/nbf.f --top nbf_line_commit_fv nbf_line_commit_fv.sv
prep -top nbf_line_commit_fv

[files]
rtl ../../rtl
nbf_line_commit_fv.sv
