# Transmit sequencer with the properties of nbf_tx_seq_props: every slot yields
# exactly one record, in slot order and by the cycle after the slot ends, the
# receive trigger comes exactly FireLatency + T0_OFFSET after each slot with the
# flag and never otherwise, a fire needs a good head entry, no clamp and no
# inhibit, and a running frame begins its next slot within the interval, sync
# timeout and grid cycle of the specification. The harness keeps T0_OFFSET at
# most 2, intervals and FALLBACK_INTERVAL at most 10 cycles, SYNC_TIMEOUT 1 to 3,
# up to 3 events and 2 repeats, and drives the head entry, sync, inhibit and
# clamp freely.
#
# Bounded proof of depth 28, which holds two whole slots at the longest interval
# after a frame start.
[options]
mode bmc
depth 28

[engines]
smtbmc yices

[script]
read_slang -D SYNTHESIS -D NBF_FORMAL nbf_tx_pkg.sv nbf_tx_seq.sv nbf_tx_seq_props.sv nbf_tx_seq_fv.sv --top nbf_tx_seq_fv
prep -top nbf_tx_seq_fv
async2sync

[files]
../../rtl/nbf_assert.svh
../../rtl/nbf_tx_pkg.sv
../../rtl/nbf_tx_seq.sv
nbf_tx_seq_props.sv
nbf_tx_seq_fv.sv
