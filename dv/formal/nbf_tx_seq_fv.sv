// Proof harness of nbf_tx_seq with any effective frame settings and a free head entry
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

  function automatic logic legal(tx_frame_t frame);
    return (frame.fallback > TxIntervalW'(TxFireLatency) + TxIntervalW'(frame.t0_offset)) &&
           (frame.sync_timeout != '0);
  endfunction

  // Register file: one action a cycle and effective settings. The intervals stay above
  // FireLatency + T0_OFFSET as the format check and the effective FALLBACK_INTERVAL keep them.
  always_comb begin
    assume (rst_ni == started_q);
    assume (!(commit_i && stop_i) && !(commit_i && abort_i) && !(stop_i && abort_i));
    assume (legal(committed_i));

    // Sample grid every other cycle
    if (started_q) begin
      assume (sample_i != sample_q);
    end

    // Fetch: a valid head is the next slot's descriptor, within the frame's limits, and
    // no head survives a frame start
    if (head_valid_i) begin
      assume (head_i.frame == slot_frame && head_i.event_no == slot_event);
      assume (head_i.interval > TxIntervalW'(TxFireLatency) + TxIntervalW'(frame.t0_offset));
      assume (head_i.span > TxSpanW'(TxFireLatency));
      assume (TxIntervalW'(head_i.span) <= head_i.interval);
    end
    if (frame_start_q) begin
      assume (!head_valid_i);
    end
  end

  // Helper invariants
  // The sequencer's state, timers and open record are stated in terms of the shadow state of
  // the properties, which makes the properties inductive. The slot timer is tied to the cycles
  // since the last slot or frame start, and the receive trigger to the cycles it has left.

  // State encoding of nbf_tx_seq, whose enum is local to the module
  localparam logic [2:0] StateIdle = 3'd0;
  localparam logic [2:0] StateFirst = 3'd1;
  localparam logic [2:0] StateGap = 3'd2;
  localparam logic [2:0] StateWindow = 3'd3;
  localparam logic [2:0] StateDefer = 3'd4;
  localparam int unsigned WaitW = TxIntervalW + TxT0W;
  localparam int unsigned TrigW = TxT0W + 2;
  localparam int unsigned RxTimerW = TxT0W + 1;
  localparam logic [WaitW-1:0] MaxTrigger = WaitW'(2 ** TxT0W - 1 + TxFireLatency);
  localparam logic [WaitW-1:0] MaxWait = WaitW'(2 ** (TxIntervalW + 1) - 1) + MaxTrigger;

  tx_frame_t run;
  logic [2:0] state;
  logic running;
  logic first;
  logic armed;
  logic tick;
  logic [WaitW-1:0] timer;
  logic [WaitW-1:0] since;
  logic [WaitW-1:0] limit;
  logic [WaitW-1:0] gap;
  logic [WaitW-1:0] fallback;
  logic [WaitW-1:0] timeout;
  logic [WaitW-1:0] window;
  logic [WaitW-1:0] align;
  logic [WaitW-1:0] t0;
  logic [WaitW-1:0] trig_left;
  logic [TrigW-1:0] trig_expect;
  logic [1:0] records;
  logic open_at;

  assign run = u_seq.frame_q;
  assign state = u_seq.state_q;
  assign running = u_seq.running_q;
  assign first = u_props.first_q;
  assign armed = u_seq.timer_armed_q;
  assign tick = u_seq.tick_q;
  assign timer = WaitW'(u_seq.timer_q);
  assign since = u_props.since_q;
  assign limit = u_props.limit_q;
  assign gap = WaitW'(u_props.gap_q);
  assign fallback = WaitW'(run.fallback);
  assign timeout = WaitW'(run.sync_timeout);
  assign window = run.external ? timeout : '0;
  assign align = WaitW'(run.align);
  assign t0 = WaitW'(run.t0_offset);
  assign trig_left = WaitW'(u_props.trig_left_q);
  assign trig_expect = u_seq.rx_armed_q ? TrigW'(u_seq.rx_timer_q) + 1'b1 : TrigW'(u_seq.rx_trig_q);
  assign records = 2'(u_seq.rec_valid_q) + 2'(u_seq.rec_open_q);
  assign open_at = u_seq.rec_valid_q;

  always_comb begin
    if (rst_ni) begin
      // Frame and its constants
      assert (state <= StateDefer);
      assert (running == (state != StateIdle));
      assert (!running || legal(run));
      assert (!running || ((since != '0) && (limit <= MaxWait)));
      assert (!u_seq.pending_q || (running && legal(u_seq.pending_frame_q)));
      assert (!running || (u_seq.last_event_q == ((run.events == '0) ? '0 : run.events - 1'b1)));
      assert (!running || (u_seq.last_frame_q == run.repeats - 1'b1));
      assert (!running || (u_seq.limited_q == (run.repeats != '0)));
      assert (!running || (u_seq.rx_load_q == RxTimerW'(run.t0_offset) + RxTimerW'(TxFireLatency - 1)));
      assert (!running || (u_seq.timeout_one_q == (run.sync_timeout <= TxIntervalW'(1))));
      assert (u_seq.frame_done_q == (u_props.running_q && !running));

      // Slot order and frame end
      assert (u_props.next_frame_q == u_seq.cur_frame_q);
      assert (u_props.next_event_q == u_seq.cur_event_q);
      assert (!running || (u_seq.cur_event_q <= u_seq.last_event_q));
      assert (!running || !u_seq.limited_q || (u_seq.cur_frame_q < run.repeats) ||
              (u_seq.final_q && (state == StateGap) && (u_seq.cur_frame_q == run.repeats) &&
               (u_seq.cur_event_q == '0)));
      assert (!running || !u_seq.final_q || (state == StateGap));
      assert (first == !u_seq.started_q);
      assert (!running || first || (state == StateGap) || (state == StateWindow) ||
              (state == StateDefer));
      assert (!running || !first || (state == StateFirst) || (state == StateWindow) ||
              (state == StateDefer));
      assert (!u_props.stopping_q || !running || (u_seq.final_q && !first));
      assert (!u_props.stop_early_q || u_props.stopping_q);

      // Receive trigger
      assert (TrigW'(u_props.trig_left_q) == trig_expect);
      assert (!(u_seq.rx_trig_q && u_seq.rx_armed_q));
      assert (trig_left <= MaxTrigger);
      assert (!u_seq.rx_armed_q || (u_seq.rx_skip_next_q == u_props.skip_q));
      assert (u_seq.rx_skip_q == (u_seq.rx_trig_q && u_props.skip_q));
      assert (!running || first || (trig_left == '0) ||
              (trig_left + since == t0 + WaitW'(TxFireLatency + 1)));
      assert (!running || !first || (state == StateFirst) || (trig_left == '0));

      // Sync, inhibit and abort history
      assert (u_props.sync_q == u_seq.sync_prev_q);
      assert (u_props.sync_rise_q[0] == u_seq.sync_edge_q);
      assert (u_props.inhibit_q == u_seq.inhibit_prev_q);
      assert (u_props.abort_seen_q == u_seq.abort_seen_q);
      assert (u_props.inhibit_rise_q == u_seq.inhibit_seen_q);
      assert ((u_props.inhibit_rise_q & ~u_props.abort_seen_q) == '0);

      // Slot timer after a slot
      assert (!running || first || (gap > t0 + WaitW'(TxFireLatency)));
      assert (!running || first || (limit == gap + window + align));
      assert (!running || first || (state != StateGap) ||
              (armed && !tick && (since != '0) && (since < gap) && (timer + since == gap + 1'b1)) ||
              (tick && !armed && (since == gap)));
      assert (!running || first || (state != StateWindow) ||
              (run.external && (since > gap) &&
               ((armed && !tick && (since < gap + timeout) && (timer + since == gap + timeout + 1'b1)) ||
                (tick && !armed && (since == gap + timeout)))));
      assert (!running || first || (state != StateDefer) || run.external || (since == gap + 1'b1));
      assert (!running || first || (state != StateDefer) || !run.external ||
              ((since > gap) && (since <= gap + timeout + 1'b1) &&
               (u_props.sync_rise_q[1] || (since == gap + timeout + 1'b1))));
      assert ((state != StateDefer) || (run.align && !sample_q));
      assert (!u_props.stop_early_q || !running || ((state == StateGap) && !first));

      // Slot timer before slot 0
      assert (!running || !first || (limit >= fallback + window + align));
      assert (!running || !first || (trig_left == '0) ||
              (limit == fallback + window + align + trig_left + since));
      assert (!running || (state != StateFirst) ||
              (armed && !tick && !u_seq.late_q && (since != '0) && (since < fallback) &&
               (timer + since == fallback + 1'b1)) ||
              (tick && !armed && !u_seq.late_q && (since == fallback)) ||
              (!armed && !tick && u_seq.late_q && (since > fallback)));
      assert (!running || (state != StateFirst) || !(u_seq.late_q || u_seq.ready_in_time_q) ||
              (limit >= fallback + window + align + since));
      assert (!running || !first || (state != StateWindow) ||
              (run.external && (armed != tick) && (!armed || ((timer >= 2) && (timer <= timeout))) &&
               (since + (armed ? timer - 1'b1 : '0) + align <= limit)));
      assert (!running || !first || (state != StateDefer) || (since <= limit));

      // Records
      assert (u_props.queued_q == records);
      assert (!u_seq.frame_done_q || ((u_props.ended_q == '0) && !u_seq.rec_open_q));
      assert (u_seq.frame_done_q || (u_props.ended_q == 2'(u_seq.rec_valid_q)));
      assert (u_seq.rec_open_q == (running && !first));
      assert (!u_seq.rec_valid_q || !running || (since == WaitW'(1)));
      assert (!running || (frame_start_q == (first && (since == WaitW'(1)))));
      assert (!frame_start_q || (!u_seq.ready_in_time_q && !u_seq.late_q));
      assert (!u_seq.in_flight_q || u_seq.rec_open_q);
      assert (!u_seq.in_flight_q || (WaitW'(u_seq.flight_q) + since + 2'd3 <= gap));
      assert (!u_seq.in_flight_q || (u_seq.flight_q <= TxSpanW'(2 ** TxSpanW - 1 - TxFireLatency)));
      assert (!u_seq.rec_open_q ||
              (u_props.queue_q[open_at].flight ==
               (u_seq.in_flight_q ? TxSpanW'(u_seq.flight_q) + 1'b1 : '0)));
    end
  end

  // Each record against its slot in the queue of the properties
  for (genvar index = 0; index < 2; index++) begin : g_record
    tx_record_t record_held;
    logic held;

    assign record_held = (index == 0 && u_seq.rec_valid_q) ? u_seq.rec_out_q : u_seq.rec_q;
    assign held = (index == 0) ? (records != '0) : (records == 2'd2);

    always_comb begin
      if (rst_ni && held) begin
        assert (record_held.frame == u_props.queue_q[index].frame);
        assert (record_held.event_no == u_props.queue_q[index].event_no);
        assert (record_held.fired == u_props.queue_q[index].fired);
        assert (record_held.rx_trig == u_props.queue_q[index].rx_trig);
        assert (record_held.flags[3:0] == u_props.queue_q[index].desc_flags);
        assert (record_held.flags.busy == u_props.queue_q[index].busy);
        assert (record_held.flags.aborted == u_props.queue_q[index].aborted);
        assert (record_held.flags.inhibited ==
                (u_props.queue_q[index].inhibited || u_props.queue_q[index].abort_inhibit));
        assert (record_held.fired == (u_props.queue_q[index].trusted &&
                                      !u_props.queue_q[index].inhibited &&
                                      !u_props.queue_q[index].busy &&
                                      !record_held.flags.sync_missing));
        assert (u_props.queue_q[index].trusted == (u_props.queue_q[index].desc_flags == '0));
        assert (!u_props.queue_q[index].abort_inhibit || u_props.queue_q[index].aborted);
        assert (record_held.fired || (u_props.queue_q[index].flight == '0));
      end
    end
  end

endmodule
