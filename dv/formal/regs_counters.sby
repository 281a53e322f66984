# The 15 event counters and the lost-entry count of the error log saturate
# and never wrap, on the real nbf_regs at full 32-bit width. Each property
# compares one cycle with the one before it, so k-induction closes at a small
# depth. Depth 4 leaves room for the reset and the history registers.
[options]
mode prove
depth 4

[engines]
smtbmc boolector

[script]
read_slang -D SYNTHESIS -D NBF_FV_COUNTERS --top nbf_regs_fv nbf_pkg.sv nbf_rst_retime.sv nbf_regs.sv nbf_regs_fv.sv
prep -top nbf_regs_fv

[files]
../../rtl/nbf_assert.svh
../../rtl/nbf_pkg.sv
../../rtl/nbf_rst_retime.sv
../../rtl/nbf_regs.sv
nbf_regs_fv.sv
