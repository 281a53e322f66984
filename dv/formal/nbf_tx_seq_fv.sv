// Proof harness of nbf_tx_seq with small frame settings and a free head entry
module nbf_tx_seq_fv
  import nbf_tx_pkg::*;
(
    input logic          clk_i,
    input logic          rst_ni,
    input logic          rst_pre_ni,
    input logic          enable_i,
    input logic          commit_i,
    input logic          stop_i,
    input logic          abort_i,
    input tx_frame_t     committed_i,
    input logic          sample_i,
    input logic          sync_i,
    input logic          inhibit_i,
    input logic          head_valid_i,
    input tx_desc_info_t head_i,
    input logic          clamp_pending_i
);

  localparam int unsigned MaxT0 = 2;
  localparam int unsigned MaxInterval = 8;
  localparam int unsigned MaxTimeout = 3;
  localparam int unsigned MaxEvents = 3;
  localparam int unsigned MaxRepeats = 2;

  tx_frame_t frame;
  logic frame_start;
  logic flush;
  logic slot;
  logic [TxFrameW-1:0] slot_frame;
  logic [TxEventW-1:0] slot_event;
  logic fire;
  logic array_abort;
  logic rx_trig;
  logic rx_skip;
  logic record_valid;
  tx_record_t record;
  logic sync_early;
  logic frame_done;
  tx_status_t status;
  logic [TxFrameW-1:0] current_frame;
  logic [TxEventW-1:0] current_event;

  nbf_tx_seq u_seq (
      .clk_i          (clk_i),
      .rst_ni         (rst_pre_ni),
      .enable_i       (enable_i),
      .commit_i       (commit_i),
      .stop_i         (stop_i),
      .abort_i        (abort_i),
      .committed_i    (committed_i),
      .sample_i       (sample_i),
      .sync_i         (sync_i),
      .inhibit_i      (inhibit_i),
      .head_valid_i   (head_valid_i),
      .head_i         (head_i),
      .clamp_pending_i(clamp_pending_i),
      .frame_o        (frame),
      .frame_start_o  (frame_start),
      .flush_o        (flush),
      .slot_o         (slot),
      .slot_frame_o   (slot_frame),
      .slot_event_o   (slot_event),
      .fire_o         (fire),
      .array_abort_o  (array_abort),
      .rx_trig_o      (rx_trig),
      .rx_skip_o      (rx_skip),
      .record_valid_o (record_valid),
      .record_o       (record),
      .sync_early_o   (sync_early),
      .frame_done_o   (frame_done),
      .status_o       (status),
      .current_frame_o(current_frame),
      .current_event_o(current_event)
  );

  nbf_tx_seq_props u_props (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .stop_i         (stop_i),
      .abort_i        (abort_i),
      .sample_i       (sample_i),
      .sync_i         (sync_i),
      .inhibit_i      (inhibit_i),
      .head_valid_i   (head_valid_i),
      .head_i         (head_i),
      .clamp_pending_i(clamp_pending_i),
      .frame_o        (frame),
      .frame_start_o  (frame_start),
      .slot_o         (slot),
      .slot_frame_o   (slot_frame),
      .slot_event_o   (slot_event),
      .fire_o         (fire),
      .rx_trig_o      (rx_trig),
      .rx_skip_o      (rx_skip),
      .record_valid_o (record_valid),
      .record_o       (record),
      .status_o       (status)
  );

  // Reset in the first cycle only
  logic started_q = 1'b0;
  logic frame_start_q = 1'b0;
  logic sample_q = 1'b0;

  always_ff @(posedge clk_i) begin
    started_q     <= 1'b1;
    frame_start_q <= frame_start;
    sample_q      <= sample_i;
  end

  // The unit retimes its reset by one flop, so it takes rst_pre_ni one cycle ahead
  // and rst_ni is the reset inside it, from which the properties start
  always_comb assume (rst_ni == u_seq.rst_n);

  // Register file: one action a cycle and effective settings, kept small. The
  // intervals stay above FireLatency + T0_OFFSET as the format check and the
  // effective FALLBACK_INTERVAL keep them.
  always_comb begin
    assume (rst_ni == started_q);
    assume (!(commit_i && stop_i) && !(commit_i && abort_i) && !(stop_i && abort_i));
    assume (committed_i.t0_offset <= TxT0W'(MaxT0));
    assume (committed_i.fallback > TxIntervalW'(TxFireLatency) + TxIntervalW'(committed_i.t0_offset));
    assume (committed_i.fallback <= TxIntervalW'(MaxInterval));
    assume (committed_i.sync_timeout != '0);
    assume (committed_i.sync_timeout <= TxIntervalW'(MaxTimeout));
    assume (committed_i.events <= TxEventW'(MaxEvents));
    assume (committed_i.repeats <= TxFrameW'(MaxRepeats));

    // Sample grid every other cycle
    if (started_q) begin
      assume (sample_i != sample_q);
    end

    // Fetch: a valid head is the next slot's descriptor, within the frame's limits, and
    // no head survives a frame start
    if (head_valid_i) begin
      assume (head_i.frame == slot_frame && head_i.event_no == slot_event);
      assume (head_i.interval > TxIntervalW'(TxFireLatency) + TxIntervalW'(frame.t0_offset));
      assume (head_i.interval <= TxIntervalW'(MaxInterval));
      assume (head_i.span > TxSpanW'(TxFireLatency));
      assume (TxIntervalW'(head_i.span) <= head_i.interval);
    end
    if (frame_start_q) begin
      assume (!head_valid_i);
    end
  end

endmodule
