# The eleven event counters and the lost-entry count of the error log of
# nbf_tx_regs saturate and never wrap, at full width. Each counter steps by one
# exactly with its own event from the ports, holds at 0xFFFFFFFF, and restarts at
# the count of the clear's own cycle, and COUNTER_SAT is raised exactly by a step
# to the top. Each property compares one cycle with the one before it, so
# k-induction closes at a small depth. Depth 4 leaves room for the reset and the
# history registers.
[options]
mode prove
depth 4

[engines]
smtbmc boolector

[script]
read_slang -D SYNTHESIS --top nbf_tx_regs_fv nbf_tx_pkg.sv nbf_rst_retime.sv nbf_tx_regs.sv nbf_tx_regs_fv.sv
prep -top nbf_tx_regs_fv

[files]
../../rtl/nbf_assert.svh
../../rtl/nbf_tx_pkg.sv
../../rtl/nbf_rst_retime.sv
../../rtl/nbf_tx_regs.sv
nbf_tx_regs_fv.sv
