# Interrupt status: an event sets its bit even when a write-one-to-clear of
# the same bit lands in the same cycle, a clear alone drops the bit, and irq_o
# follows the enabled bits. Events and clears are also tied to the end-of-line
# beat and the APB write that cause them. Every property spans one clock, so
# k-induction at depth 4 closes it with room for the reset.
[options]
mode prove
depth 4

[engines]
smtbmc boolector

[script]
read_slang -D SYNTHESIS -D NBF_FV_IRQ --top nbf_regs_fv nbf_pkg.sv nbf_rst_retime.sv nbf_regs.sv nbf_regs_fv.sv
prep -top nbf_regs_fv

[files]
../../rtl/nbf_assert.svh
../../rtl/nbf_pkg.sv
../../rtl/nbf_rst_retime.sv
../../rtl/nbf_regs.sv
nbf_regs_fv.sv
