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
# which with the slot order is what the fetch proof assumes of its slots. The
# harness keeps T0_OFFSET at most 2, intervals and FALLBACK_INTERVAL at most 8
# cycles, SYNC_TIMEOUT 1 to 3, up to 3 events and 2 repeats. It drives sync,
# inhibit and clamp freely, and the head entry too, except that a valid head is
# the next slot's descriptor and none survives a frame start, as the fetch proof
# shows.
#
# Bounded proof of depth 20. In cover mode a fired record with ABORTED and
# INHIBITED is reached at step 5, an external slot deferred to the sample grid
# and a frame ended by a stop at its boundary at step 9, and the record of the
# third slot of a frame at step 15.
[options]
mode bmc
depth 20

[engines]
smtbmc yices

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
