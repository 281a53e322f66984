// Properties of the sequencer and fetch, and the cover points, bound into the transmit beamformer
// The properties start from the reset inside each unit, behind its retiming flop
bind nbf_tx_seq nbf_tx_seq_props u_props (
    .*,
    .rst_ni(rst_n)
);

bind nbf_tx_fetch nbf_tx_fetch_props u_props (
    .*,
    .rst_ni       (rst_n),
    .check_beat_i (own_beat),
    .check_index_i(beat_q)
);

bind nbf_tx_top nbf_tx_cover u_cover (
    .clk_i        (clk_i),
    .rst_n        (rst_n),
    .enable       (reg_enable),
    .commit       (reg_commit),
    .stop         (reg_stop),
    .abort        (reg_abort),
    .frame        (frame),
    .slot         (slot),
    .slot_frame   (slot_frame),
    .fire         (fire),
    .record_valid (record_valid),
    .record       (record),
    .head_valid   (head_valid),
    .clamp_pending(clamp_pending),
    .inhibit      (inhibit_level),
    .sync_early   (sync_early),
    .frame_done   (frame_done),
    .go           (u_seq.go),
    .go_missing   (u_seq.go_missing),
    .go_deadline  (u_seq.go_deadline),
    .defer        (u_seq.defer),
    .in_flight    (u_seq.in_flight_q),
    .switch_frame (u_seq.switch_frame),
    .running      (u_seq.running_q),
    .desc_last    (u_fetch.own_last),
    .log_lose     (u_regs.log_lose)
);
