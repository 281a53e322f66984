# Transmit sequencer with the properties of nbf_tx_seq_props. Every slot yields
# exactly one record, in slot order and by the cycle after the slot ends, with
# the fired bit, receive flag and the flags of the slot start, and with ABORTED
# (and INHIBITED for an inhibit) exactly when an abort is applied between the
# slot start and the last driven cycle of its fired event. The event fires
# exactly when the head entry is good and no inhibit, clamp or sync timeout
# stands in the way. The receive trigger comes exactly FireLatency + T0_OFFSET
# after each slot with the flag and never otherwise. Internal slots begin in
# their due cycle and external ones after a sync edge or at the timeout, one
# cycle later to meet the sample grid with ALIGN, and a running frame begins its
# next slot within the interval, the sync timeout and that grid cycle. Slots
# come in event order across the repeats and never past the frame's last. After
# a stop no slot begins, and a stop before the due cycle ends the frame there,
# which with the slot order is what the fetch proof assumes of its slots.
#
# The harness takes any effective frame settings that the format check and the
# register file allow: FALLBACK_INTERVAL and every descriptor interval above
# FireLatency + T0_OFFSET, a SYNC_TIMEOUT of at least 1, and a span above
# FireLatency and within its interval. It drives sync, inhibit and clamp
# freely, and the head entry too, except that a valid head is the next slot's
# descriptor and none survives a frame start, as the fetch proof shows.
#
# Unbounded proof by induction (depth 1) with the helper invariants of
# nbf_tx_seq_fv, which tie the sequencer's state, slot timer, receive trigger,
# open record and flight counter to the shadow state of the properties. One-off
# cover runs of the harness (depth 20) reached a fired record with ABORTED and
# INHIBITED at step 5, an external slot deferred to the sample grid at step 4, a
# frame ended by a stop at its boundary at step 9, slot 0 firing with a head
# that was ready only after its deadline at step 11, and the record of the
# third slot of a frame at step 15.
[options]
mode prove
depth 1
timeout 600

[engines]
smtbmc bitwuzla

[script]
read_slang -D SYNTHESIS -D NBF_FORMAL nbf_tx_pkg.sv nbf_rst_retime.sv nbf_tx_seq.sv nbf_tx_seq_props.sv nbf_tx_seq_fv.sv --top nbf_tx_seq_fv
prep -top nbf_tx_seq_fv
async2sync

[files]
../../rtl/nbf_assert.svh
../../rtl/nbf_tx_pkg.sv
../../rtl/nbf_rst_retime.sv
../../rtl/nbf_tx_seq.sv
nbf_tx_seq_props.sv
nbf_tx_seq_fv.sv
