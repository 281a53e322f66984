// Transmit sequencer: running frame, slot timing, fire decision and records
//
// We hold the running frame and one down-counter that times the next due
// cycle, the first-slot deadline or the sync window. A slot begins in the cycle
// the slot decision goes high, which also gates the fire with the head entry,
// the inhibit and the array clamp of that cycle. A second counter sends the
// receive trigger and a third tracks the fired event in flight for the aborted
// flag. The record of a slot is collected while the slot runs and handed on
// from a flop in the cycle after it ends.
module nbf_tx_seq
  import nbf_tx_pkg::*;
(
    input  logic                         clk_i,
    input  logic                         rst_ni,
    input  logic                         enable_i,
    input  logic                         commit_i,
    input  logic                         stop_i,
    input  logic                         abort_i,
    input  tx_frame_t                    committed_i,
    input  logic                         sample_i,
    input  logic                         sync_i,
    input  logic                         inhibit_i,
    input  logic                         head_valid_i,
    input  tx_desc_info_t                head_i,
    input  logic                         clamp_pending_i,
    output tx_frame_t                    frame_o,
    output logic                         frame_start_o,
    output logic                         flush_o,
    output logic                         slot_o,
    output logic          [TxFrameW-1:0] slot_frame_o,
    output logic          [TxEventW-1:0] slot_event_o,
    output logic                         fire_o,
    output logic          [TxClampW-1:0] abort_clamp_o,
    output logic                         array_abort_o,
    output logic                         rx_trig_o,
    output logic                         rx_skip_o,
    output logic                         record_valid_o,
    output tx_record_t                   record_o,
    output logic                         sync_early_o,
    output logic                         frame_done_o,
    output tx_status_t                   status_o,
    output logic          [TxFrameW-1:0] current_frame_o,
    output logic          [TxEventW-1:0] current_event_o
);

  // Reset, retimed at the entry of the unit
  logic rst_n;

  nbf_rst_retime u_rst_retime (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .rst_no(rst_n)
  );

  `include "nbf_assert.svh"

  localparam int unsigned RxTimerW = TxT0W + 1;
  localparam logic [RxTimerW-1:0] RxLead = RxTimerW'(TxFireLatency - 1);
  localparam logic [TxSpanW-1:0] FlightLead = TxSpanW'(TxFireLatency);

  typedef enum logic [2:0] {
    SeqIdle,
    SeqFirst,
    SeqGap,
    SeqWindow,
    SeqDefer
  } seq_state_e;

  // Frame
  seq_state_e state_q, state_d;
  logic running_q, running_d;
  tx_frame_t frame_q;
  logic pending_q, pending_d;
  tx_frame_t pending_frame_q;
  logic final_q, final_d;
  logic started_q, started_d;
  logic late_q, late_d;
  logic ready_in_time_q, ready_in_time_d;
  logic defer_missing_q, defer_missing_d;

  // Per-frame constants
  logic [TxEventW-1:0] last_event_q;
  logic [TxFrameW-1:0] last_frame_q;
  logic limited_q;
  logic [RxTimerW-1:0] rx_load_q;
  logic timeout_one_q;

  // Next slot
  logic [TxFrameW-1:0] cur_frame_q, cur_frame_d;
  logic [TxEventW-1:0] cur_event_q, cur_event_d;

  // Slot timer
  logic [TxIntervalW-1:0] timer_q, timer_d;
  logic timer_armed_q, timer_armed_d;
  logic tick_q, tick_d;
  logic timer_load;
  logic timer_load_one;
  logic [TxIntervalW-1:0] timer_value;

  // Receive trigger
  logic [RxTimerW-1:0] rx_timer_q, rx_timer_d;
  logic rx_armed_q, rx_armed_d;
  logic rx_skip_next_q, rx_skip_next_d;
  logic rx_trig_q, rx_trig_d;
  logic rx_skip_q, rx_skip_d;
  logic rx_owed;

  // Fired event in flight
  logic [TxSpanW-1:0] flight_q, flight_d;
  logic in_flight_q, in_flight_d;

  // Record
  logic rec_open_q, rec_open_d;
  tx_record_t rec_q, rec_d;
  tx_record_t rec_now;
  logic rec_valid_q;
  tx_record_t rec_out_q;

  // Sync and inhibit
  logic sync_prev_q;
  logic sync_edge_q;
  logic inhibit_prev_q;
  logic inhibit_rise;
  logic abort_seen;
  logic [1:0] abort_seen_q;
  logic [1:0] inhibit_seen_q;
  logic sync_early_q;
  logic frame_done_q;

  // Decisions of this cycle
  logic commit_in;
  logic ready_in_time;
  logic due_now;
  logic want;
  logic want_missing;
  logic go;
  logic go_missing;
  logic go_deadline;
  logic defer;
  logic open_window;
  logic end_due;
  logic early;
  logic slot_go;
  logic switch_frame;
  logic slot_begin;
  logic stop_now;
  logic finish;
  logic restart;
  logic frame_start;
  logic rec_close;
  tx_frame_t start_frame;

  // Slot outcome
  logic head_match;
  logic head_ok;
  logic trusted;
  logic fire;
  logic rx_flag;
  logic slot_last;
  logic [TxIntervalW-1:0] slot_interval;
  tx_flags_t slot_flags;

  assign commit_in = commit_i && enable_i;
  assign inhibit_rise = inhibit_i && !inhibit_prev_q;
  assign abort_seen = abort_i || inhibit_rise;
  assign rx_owed = rx_armed_q || rx_trig_q;

  // Descriptor 0 makes slot 0 due only when it is ready by the deadline cycle. One that
  // arrives later, while the old frame's trigger still holds the slot, must not open a sync
  // window, so the slot then begins directly once that wait is over.
  assign ready_in_time = ready_in_time_q || (head_valid_i && !late_q);

  // Head entry
  // The slot timing looks at head_valid_i alone. The index compare only keeps a stray entry
  // from firing, and it stays off the frame decisions to keep them short.
  assign head_match = (head_i.frame == cur_frame_q) && (head_i.event_no == cur_event_q);
  assign head_ok = head_valid_i && head_match;
  assign trusted = head_ok && (head_i.status == DescGood);

  // Slot timing
  always_comb begin
    due_now      = 1'b0;
    want         = 1'b0;
    want_missing = 1'b0;
    go           = 1'b0;
    go_missing   = 1'b0;
    go_deadline  = 1'b0;
    defer        = 1'b0;
    open_window  = 1'b0;
    end_due      = 1'b0;
    early        = 1'b0;

    unique case (state_q)
      // Slot 0 is due when its descriptor is ready by the deadline, or else begins at the
      // deadline with the head of that cycle, past the sample grid and any sync
      SeqFirst: begin
        if (!rx_owed) begin
          if (ready_in_time) begin
            due_now = 1'b1;
          end else if (tick_q || late_q) begin
            go          = 1'b1;
            go_deadline = 1'b1;
          end
        end
      end
      SeqGap: begin
        if (tick_q) begin
          end_due = final_q;
          due_now = !final_q;
        end else begin
          early = sync_edge_q;
        end
      end
      SeqWindow: begin
        if (tick_q) begin
          want         = 1'b1;
          want_missing = 1'b1;
          early        = sync_edge_q;
        end else begin
          want = sync_edge_q;
        end
      end
      SeqDefer: begin
        go         = 1'b1;
        go_missing = defer_missing_q;
        early      = sync_edge_q;
      end
      default: ;
    endcase

    // Internal mode begins at the due cycle, external mode at an edge in the window
    if (due_now) begin
      if (!frame_q.external || sync_edge_q) begin
        want = 1'b1;
      end else begin
        open_window = 1'b1;
      end
    end

    // Sample grid
    if (want) begin
      if (frame_q.align && !sample_i) begin
        defer = 1'b1;
      end else begin
        go         = 1'b1;
        go_missing = want_missing;
      end
    end

    early = early && frame_q.external;
  end

  // Frame control
  // A stop that acts while the next slot is already due, or before slot 0, ends the frame at once.
  assign slot_go = go && !abort_i;
  assign switch_frame = slot_go && pending_q && !stop_i;
  assign slot_begin = slot_go && !switch_frame;
  assign stop_now = stop_i && !slot_begin && !((state_q == SeqGap) && !tick_q);
  assign finish = running_q && (abort_i || stop_now || end_due);
  assign restart = finish && !abort_i && !stop_i && (pending_q || commit_in);
  assign frame_start = (!running_q && commit_in) || switch_frame || restart;
  assign start_frame = pending_q ? pending_frame_q : committed_i;
  assign rec_close = rec_open_q && (slot_begin || finish || switch_frame);

  // Slot outcome
  assign fire = slot_begin && trusted && !inhibit_i && !clamp_pending_i && !go_missing;
  assign rx_flag = trusted ? head_i.rx_trig : frame_q.rx_trig_default;
  assign slot_interval = trusted ? head_i.interval : frame_q.fallback;
  assign slot_last = limited_q && (cur_frame_q == last_frame_q) && (cur_event_q == last_event_q);

  always_comb begin
    slot_flags              = '0;
    slot_flags.not_ready    = !head_ok;
    slot_flags.crc          = head_ok && (head_i.status == DescCrc);
    slot_flags.axi          = head_ok && (head_i.status == DescAxi);
    slot_flags.format       = head_ok && (head_i.status == DescFormat);
    slot_flags.inhibited    = inhibit_i;
    slot_flags.busy         = clamp_pending_i;
    slot_flags.sync_missing = go_missing;
  end

  // Open record with the aborts of this cycle
  // An abort seen now is applied two cycles later, so the in-flight count already ends two
  // cycles before the last driven cycle.
  always_comb begin
    rec_now = rec_q;
    if (rec_open_q && in_flight_q && abort_seen) begin
      rec_now.flags.aborted = 1'b1;
      if (inhibit_rise) begin
        rec_now.flags.inhibited = 1'b1;
      end
    end
  end

  // Next state
  always_comb begin
    state_d         = state_q;
    running_d       = running_q;
    pending_d       = pending_q;
    final_d         = final_q;
    started_d       = started_q;
    late_d          = late_q || ((state_q == SeqFirst) && tick_q);
    ready_in_time_d = (state_q == SeqFirst) && ready_in_time;
    defer_missing_d = defer_missing_q;
    cur_frame_d     = cur_frame_q;
    cur_event_d     = cur_event_q;
    rec_open_d      = rec_open_q;
    rec_d           = rec_now;
    timer_load      = 1'b0;
    timer_load_one  = 1'b0;
    timer_value     = slot_interval;

    // Commits
    if (abort_i || stop_i) begin
      pending_d = 1'b0;
    end else if (frame_start) begin
      pending_d = pending_q && commit_in;
    end else if (commit_in && running_q) begin
      pending_d = 1'b1;
    end

    if (stop_i) begin
      final_d = 1'b1;
    end

    // Slot start
    if (rec_close) begin
      rec_open_d = 1'b0;
    end
    if (slot_begin) begin
      state_d        = SeqGap;
      started_d      = 1'b1;
      timer_load     = 1'b1;
      rec_open_d     = 1'b1;
      rec_d.frame    = cur_frame_q;
      rec_d.event_no = cur_event_q;
      rec_d.fired    = fire;
      rec_d.rx_trig  = rx_flag;
      rec_d.flags    = slot_flags;

      // An abort seen in the two cycles before a fire applies in S + 1 or S
      if (fire && (abort_seen_q != '0)) begin
        rec_d.flags.aborted = 1'b1;
      end
      if (fire && (inhibit_seen_q != '0)) begin
        rec_d.flags.inhibited = 1'b1;
      end
      if (slot_last) begin
        final_d = 1'b1;
      end
      if (cur_event_q == last_event_q) begin
        cur_event_d = '0;
        cur_frame_d = cur_frame_q + 1'b1;
      end else begin
        cur_event_d = cur_event_q + 1'b1;
      end
    end else if (defer) begin
      state_d         = SeqDefer;
      defer_missing_d = want_missing;
    end else if (open_window) begin
      state_d        = SeqWindow;
      timer_load     = 1'b1;
      timer_load_one = timeout_one_q;
      timer_value    = frame_q.sync_timeout;
    end

    // Frame end and start
    if (finish) begin
      state_d   = SeqIdle;
      running_d = 1'b0;
    end
    if (frame_start) begin
      state_d         = SeqFirst;
      running_d       = 1'b1;
      final_d         = 1'b0;
      started_d       = 1'b0;
      late_d          = 1'b0;
      ready_in_time_d = 1'b0;
      cur_frame_d     = '0;
      cur_event_d     = '0;
      timer_load      = 1'b1;
      timer_load_one  = 1'b0;
      timer_value     = start_frame.fallback;
    end
  end

  // Slot timer
  // The counter holds the cycles left to its tick, and the tick is taken from a flop
  // so the 24-bit compare ends in a register.
  always_comb begin
    if (timer_load) begin
      timer_d       = timer_value;
      tick_d        = timer_load_one;
      timer_armed_d = !timer_load_one;
    end else if (timer_armed_q) begin
      timer_d       = timer_q - 1'b1;
      tick_d        = timer_q == TxIntervalW'(2);
      timer_armed_d = !tick_d;
    end else begin
      timer_d       = timer_q;
      tick_d        = 1'b0;
      timer_armed_d = 1'b0;
    end
  end

  // Receive trigger of the slot, TxFireLatency + T0_OFFSET after its start
  always_comb begin
    rx_timer_d     = rx_timer_q;
    rx_armed_d     = rx_armed_q;
    rx_skip_next_d = rx_skip_next_q;
    rx_trig_d      = 1'b0;
    rx_skip_d      = 1'b0;
    if (rx_armed_q) begin
      rx_timer_d = rx_timer_q - 1'b1;
      if (rx_timer_q == RxTimerW'(1)) begin
        rx_armed_d = 1'b0;
        rx_trig_d  = 1'b1;
        rx_skip_d  = rx_skip_next_q;
      end
    end
    if (slot_begin && rx_flag) begin
      rx_timer_d     = rx_load_q;
      rx_armed_d     = 1'b1;
      rx_skip_next_d = !fire;
    end
  end

  // Fired event in flight
  always_comb begin
    flight_d    = flight_q;
    in_flight_d = in_flight_q;
    if (in_flight_q) begin
      if (flight_q == '0) begin
        in_flight_d = 1'b0;
      end else begin
        flight_d = flight_q - 1'b1;
      end
    end
    if (rec_close) begin
      in_flight_d = 1'b0;
    end
    if (fire) begin
      flight_d    = head_i.span - FlightLead;
      in_flight_d = 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      state_q         <= SeqIdle;
      running_q       <= 1'b0;
      pending_q       <= 1'b0;
      final_q         <= 1'b0;
      started_q       <= 1'b0;
      late_q          <= 1'b0;
      ready_in_time_q <= 1'b0;
      defer_missing_q <= 1'b0;
      cur_frame_q     <= '0;
      cur_event_q     <= '0;
      timer_q         <= '0;
      timer_armed_q   <= 1'b0;
      tick_q          <= 1'b0;
      rx_timer_q      <= '0;
      rx_armed_q      <= 1'b0;
      rx_skip_next_q  <= 1'b0;
      rx_trig_q       <= 1'b0;
      rx_skip_q       <= 1'b0;
      flight_q        <= '0;
      in_flight_q     <= 1'b0;
      rec_open_q      <= 1'b0;
      rec_q           <= '0;
      rec_valid_q     <= 1'b0;
      rec_out_q       <= '0;
      sync_prev_q     <= 1'b0;
      sync_edge_q     <= 1'b0;
      inhibit_prev_q  <= 1'b0;
      abort_seen_q    <= '0;
      inhibit_seen_q  <= '0;
      sync_early_q    <= 1'b0;
      frame_done_q    <= 1'b0;
    end else begin
      state_q         <= state_d;
      running_q       <= running_d;
      pending_q       <= pending_d;
      final_q         <= final_d;
      started_q       <= started_d;
      late_q          <= late_d;
      ready_in_time_q <= ready_in_time_d;
      defer_missing_q <= defer_missing_d;
      cur_frame_q     <= cur_frame_d;
      cur_event_q     <= cur_event_d;
      timer_q         <= timer_d;
      timer_armed_q   <= timer_armed_d;
      tick_q          <= tick_d;
      rx_timer_q      <= rx_timer_d;
      rx_armed_q      <= rx_armed_d;
      rx_skip_next_q  <= rx_skip_next_d;
      rx_trig_q       <= rx_trig_d;
      rx_skip_q       <= rx_skip_d;
      flight_q        <= flight_d;
      in_flight_q     <= in_flight_d;
      rec_open_q      <= rec_open_d;
      rec_q           <= rec_d;
      rec_valid_q     <= rec_close;
      if (rec_close) begin
        rec_out_q <= rec_now;
      end
      sync_prev_q    <= sync_i;
      sync_edge_q    <= sync_i && !sync_prev_q;
      inhibit_prev_q <= inhibit_i;
      abort_seen_q   <= {abort_seen_q[0], abort_seen};
      inhibit_seen_q <= {inhibit_seen_q[0], inhibit_rise};
      sync_early_q   <= early && running_q;
      frame_done_q   <= finish && !frame_start;
    end
  end

  // Frame settings and their per-frame constants
  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      frame_q         <= '0;
      pending_frame_q <= '0;
      last_event_q    <= '0;
      last_frame_q    <= '0;
      limited_q       <= 1'b0;
      rx_load_q       <= '0;
      timeout_one_q   <= 1'b0;
    end else begin
      if (commit_i) begin
        pending_frame_q <= committed_i;
      end
      if (frame_start) begin
        frame_q       <= start_frame;
        last_event_q  <= (start_frame.events == '0) ? '0 : start_frame.events - 1'b1;
        last_frame_q  <= start_frame.repeats - 1'b1;
        limited_q     <= start_frame.repeats != '0;
        rx_load_q     <= RxTimerW'(start_frame.t0_offset) + RxLead;
        timeout_one_q <= start_frame.sync_timeout <= TxIntervalW'(1);
      end
    end
  end

  assign frame_o         = frame_start ? start_frame : frame_q;
  assign frame_start_o   = frame_start;
  assign flush_o         = stop_i || abort_i;
  assign slot_o          = slot_begin;
  assign slot_frame_o    = cur_frame_q;
  assign slot_event_o    = cur_event_q;
  assign fire_o          = fire;
  assign abort_clamp_o   = frame_q.abort_clamp;

  // Array abort
  // Each abort is held for the two cycles before its A, so a fire in A - 1 or A is cancelled
  // by the array and a fire after A is not. A held inhibit keeps the array forced, but the hold
  // drops in the cycle the synchronized level falls, where a slot may fire again.
  assign array_abort_o   = (abort_seen_q != '0) || (inhibit_prev_q && inhibit_i);
  // The receive block samples the trigger while this block may be in reset alone,
  // so both drop with the reset flop on one clock edge through a timed path rather
  // than through the clear pins of their own flops
  assign rx_trig_o       = rx_trig_q && rst_n;
  assign rx_skip_o       = rx_skip_q && rst_n;
  assign record_valid_o  = rec_valid_q;
  assign record_o        = rec_out_q;
  assign sync_early_o    = sync_early_q;
  assign frame_done_o    = frame_done_q;
  assign current_frame_o = cur_frame_q;
  assign current_event_o = cur_event_q;

  always_comb begin
    status_o                = '0;
    status_o.running        = running_q;
    status_o.waiting        = running_q && !started_q;
    status_o.commit_pending = pending_q;
    status_o.inhibit        = inhibit_i;
  end

`ifndef SYNTHESIS
  // Shadow state of the checks
  logic [1:0] chk_open_q;
  logic [TxFrameW-1:0] chk_frame_q[2];
  logic [TxEventW-1:0] chk_event_q[2];
  logic [0:0] chk_push;
  logic chk_owed_q;
  logic chk_seen_q;
  logic [TxFrameW-1:0] chk_last_frame_q;
  logic [TxEventW-1:0] chk_last_event_q;
  logic [TxEventW-1:0] chk_events_q;
  logic [TxIntervalW-1:0] chk_gap_q;
  logic chk_record_next;
  logic chk_fired_flags;
  logic chk_head_next;
  logic chk_same_frame;
  logic chk_next_frame;

  // Slots waiting for their record, oldest first
  assign chk_push = record_valid_o ? chk_open_q[0] - 1'b1 : chk_open_q[0];

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      chk_open_q       <= '0;
      chk_frame_q      <= '{default: '0};
      chk_event_q      <= '{default: '0};
      chk_owed_q       <= 1'b0;
      chk_seen_q       <= 1'b0;
      chk_last_frame_q <= '0;
      chk_last_event_q <= '0;
      chk_events_q     <= '0;
      chk_gap_q        <= '0;
    end else begin
      if (record_valid_o) begin
        chk_frame_q[0] <= chk_frame_q[1];
        chk_event_q[0] <= chk_event_q[1];
      end
      if (slot_o) begin
        chk_frame_q[chk_push] <= slot_frame_o;
        chk_event_q[chk_push] <= slot_event_o;
      end
      chk_open_q <= chk_open_q + 2'(slot_o) - 2'(record_valid_o);

      // Receive triggers owed
      if (slot_o && rx_flag) begin
        chk_owed_q <= 1'b1;
      end else if (rx_trig_o) begin
        chk_owed_q <= 1'b0;
      end

      // Previous slot of the running frame
      if (slot_o) begin
        chk_gap_q <= TxIntervalW'(1);
      end else if (chk_gap_q != '1) begin
        chk_gap_q <= chk_gap_q + 1'b1;
      end
      if (frame_start_o) begin
        chk_seen_q   <= 1'b0;
        chk_events_q <= frame_o.events;
      end else if (slot_o) begin
        chk_seen_q       <= 1'b1;
        chk_last_frame_q <= slot_frame_o;
        chk_last_event_q <= slot_event_o;
      end
    end
  end

  assign chk_record_next = (record_o.frame == chk_frame_q[0]) &&
                           (record_o.event_no == chk_event_q[0]);
  assign chk_head_next = (head_i.frame == slot_frame_o) && (head_i.event_no == slot_event_o);
  assign chk_same_frame = (slot_frame_o == chk_last_frame_q) &&
                          (slot_event_o == chk_last_event_q + 1'b1);
  assign chk_next_frame = (slot_frame_o == chk_last_frame_q + 1'b1) && (slot_event_o == '0) &&
                          ((chk_last_event_q + 1'b1 == chk_events_q) || (chk_events_q == '0));

  // A fired slot carries INHIBITED only together with ABORTED
  assign chk_fired_flags = (record_o.flags[3:0] == '0) && !record_o.flags.busy &&
                           !record_o.flags.sync_missing &&
                           (!record_o.flags.inhibited || record_o.flags.aborted);

  // Records
  `NBF_ASSERT(RecordsBounded, chk_open_q <= 2'd2)
  `NBF_ASSERT(RecordHasSlot, record_valid_o |-> chk_open_q != '0)
  `NBF_ASSERT(RecordInOrder, record_valid_o |-> chk_record_next)
  `NBF_ASSERT(RecordsDoneWhenIdle, !running_q && !rec_open_q && !rec_valid_q |-> chk_open_q == '0)
  `NBF_ASSERT(RecordFiredNotSkipped, record_valid_o && record_o.fired |-> chk_fired_flags)

  // Fire
  `NBF_ASSERT(FireInSlot, fire_o |-> slot_o)
  `NBF_ASSERT(NoFireWhileClamp, fire_o |-> !clamp_pending_i)
  `NBF_ASSERT(NoFireWhileInhibited, fire_o |-> !inhibit_i)
  `NBF_ASSERT(FireNeedsGoodHead, fire_o |-> head_valid_i && (head_i.status == DescGood))
  `NBF_ASSERT(FireSpanLegal, fire_o |-> head_i.span > FlightLead)
  `NBF_ASSERT(HeadIsNextSlot, slot_o && head_valid_i |-> chk_head_next)
  `NBF_COVER(FireAtInhibitTail, fire_o && inhibit_prev_q)

  // Receive trigger
  `NBF_ASSERT(TriggerOwed, rx_trig_o |-> chk_owed_q)
  `NBF_ASSERT(TriggerSentBeforeSlot, slot_o |-> !rx_owed && !chk_owed_q)
  `NBF_ASSERT(SkipWithTrigger, rx_skip_o |-> rx_trig_o)
  `NBF_ASSERT(OneTriggerAtATime, rx_trig_o |=> !rx_trig_o)

  // Slots
  `NBF_ASSERT(SlotWhileRunning, slot_o |-> running_q)
  `NBF_ASSERT(IntervalLegal, slot_o |-> slot_interval >= TxIntervalW'(TxMinInterval))
  `NBF_ASSERT(FirstSlotZero, slot_o && !chk_seen_q |-> (slot_frame_o == '0) && (slot_event_o == '0))
  `NBF_ASSERT(SlotsInOrder, slot_o && chk_seen_q |-> chk_same_frame || chk_next_frame)
  `NBF_ASSERT(SlotAligned, slot_o && frame_q.align && !go_deadline |-> sample_i)
  `NBF_COVER(FirstSlotLateHeadFires, fire_o && go_deadline)
  `NBF_ASSERT(SlotApart, slot_o && chk_seen_q |-> chk_gap_q >= TxIntervalW'(TxMinInterval))

  // Control
  `NBF_ASSERT(OneCtrlAction, $onehot0({commit_i, stop_i, abort_i}))
  `NBF_ASSERT(NoSlotAtAbort, abort_i |-> !slot_o && !fire_o)
  `NBF_ASSERT(StartDropsHead, frame_start_o |=> !head_valid_i)
  `NBF_ASSERT(AbortForcesArray, abort_seen |=> array_abort_o [* 2])
  `NBF_ASSERT(HeldInhibitForcesArray, inhibit_i ##1 inhibit_i |-> array_abort_o)
  `NBF_ASSERT(FireAbortedByArray, fire_o && array_abort_o |=> rec_q.flags.aborted)
  // A stop before slot 0 begins ends the frame at once
  `NBF_ASSERT(StopBeforeFirstSlot, stop_i && running_q && !started_q && !slot_o |=> !running_q)
  // A commit acting in the cycle of a frame start waits for the next boundary
  `NBF_ASSERT(CommitAtStartPends,
              frame_start_o && running_q && commit_in && pending_q |=> pending_q)
  `NBF_ASSERT_KNOWN(SlotKnown, slot_o)
  `NBF_ASSERT_KNOWN(FireKnown, fire_o)
  `NBF_ASSERT_KNOWN(FrameStartKnown, frame_start_o)
`endif

endmodule
