# Transmit descriptor fetch with the properties of nbf_tx_fetch_props. Each
# fetch starts at the next descriptor in event order, at most once, at most two
# ahead of the next slot and never for a slot that has begun or past the frame,
# and within 2 cycles of an entry, the bus and the descriptor becoming free. One
# burst is outstanding with its address held, every beat of the live burst
# reaches the checker at its own index and no stray or drained beat does, the
# buffer holds at most two entries, and the head is valid exactly when the next
# slot's descriptor had its rlast beat two cycles before or earlier. The checker
# is cut out with a free outcome, the AXI slave is free (rlast may come on any
# beat, beats may come with no burst outstanding), frames have any event count
# and repeat count at base 0 and stride 256, and slots come in order while a
# frame runs, also in the cycle of a stop. NCH is 2.
#
# Unbounded proof by induction (depth 1) with the helper invariants of
# nbf_tx_fetch_fv, which tie the fetch position, the two entries, the burst and
# the beat count to the shadow state of the properties. One-off cover runs of
# the harness (depth 18) reached a frame restart after a slot at step 3, a
# drained burst at step 4, a fetch in frame 1 of a frame that repeats forever
# at step 4, and both entries full with a valid head at step 6.
[options]
mode prove
depth 1
timeout 600

[engines]
smtbmc bitwuzla

[script]
read_slang -D SYNTHESIS -D NBF_FORMAL nbf_tx_pkg.sv nbf_rst_retime.sv nbf_tx_check_fv.sv nbf_tx_fetch.sv nbf_tx_fetch_props.sv nbf_tx_fetch_fv.sv --top nbf_tx_fetch_fv
prep -top nbf_tx_fetch_fv
async2sync

[files]
../../rtl/nbf_assert.svh
../../rtl/nbf_tx_pkg.sv
../../rtl/nbf_rst_retime.sv
../../rtl/nbf_tx_fetch.sv
nbf_tx_check_fv.sv
nbf_tx_fetch_props.sv
nbf_tx_fetch_fv.sv
