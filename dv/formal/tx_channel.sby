# Transmit channel under any input sequence, with the harness in
# nbf_tx_channel_fv.sv. Outputs are one-hot or off, positive and negative never
# follow each other directly, nothing drives before FireLatency + delay after an
# enabled start or ever after a disabled one, and after an abort only the clamp
# shows, once and for at most ABORT_CLAMP cycles. The pulser flops may be
# cleared ahead of the rest of the channel, as a fall of rst_ni of the top does.
# The end of a waveform is left to simulation. Unbounded proof by induction.
[options]
mode prove
depth 4

[engines]
smtbmc yices

[script]
read_slang -D SYNTHESIS nbf_tx_pkg.sv nbf_tx_channel.sv nbf_tx_channel_fv.sv --top nbf_tx_channel_fv
prep -top nbf_tx_channel_fv
async2sync

[files]
../../rtl/nbf_assert.svh
../../rtl/nbf_tx_pkg.sv
../../rtl/nbf_tx_channel.sv
nbf_tx_channel_fv.sv
