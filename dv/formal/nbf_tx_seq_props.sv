// Sequencer properties: records, receive trigger, fire decision and slot progress
//
// We follow the sequencer from its ports alone. A queue holds the slots that
// have begun without a record, each with what its slot start and the aborts
// during its event say the record must hold. A counter replays the receive
// trigger owed by the last slot, and a second counter times the next slot from
// the settings of the running frame and the sync edges. The proof harness and
// the transmit testbench both bind this module, with NBF_FORMAL selecting the
// immediate assertions that the proof tools take.
module nbf_tx_seq_props
  import nbf_tx_pkg::*;
(
    input logic                         clk_i,
    input logic                         rst_ni,
    input logic                         stop_i,
    input logic                         abort_i,
    input logic                         sample_i,
    input logic                         sync_i,
    input logic                         inhibit_i,
    input logic                         head_valid_i,
    input tx_desc_info_t                head_i,
    input logic                         clamp_pending_i,
    input tx_frame_t                    frame_o,
    input logic                         frame_start_o,
    input logic                         slot_o,
    input logic          [TxFrameW-1:0] slot_frame_o,
    input logic          [TxEventW-1:0] slot_event_o,
    input logic                         fire_o,
    input logic                         rx_trig_o,
    input logic                         rx_skip_o,
    input logic                         record_valid_o,
    input tx_record_t                   record_o,
    input tx_status_t                   status_o
);

  localparam int unsigned Depth = 3;
  localparam int unsigned CountW = 2;
  localparam int unsigned TrigW = TxT0W + 2;
  localparam int unsigned WaitW = TxIntervalW + TxT0W;

  typedef struct packed {
    logic [TxFrameW-1:0] frame;
    logic [TxEventW-1:0] event_no;
    logic fired;
    logic rx_trig;
    logic trusted;
    logic inhibited;
    logic busy;
    logic [3:0] desc_flags;
    logic aborted;
    logic abort_inhibit;
    logic [TxSpanW-1:0] flight;
  } slot_t;

  // Slot outcome as the specification gives it
  logic trusted;
  logic rx_flag;
  logic [TxIntervalW-1:0] interval;
  logic [TxIntervalW-1:0] window;
  logic running;
  logic [3:0] desc_flags;

  assign trusted = head_valid_i && (head_i.status == DescGood);
  assign rx_flag = trusted ? head_i.rx_trig : frame_o.rx_trig_default;
  assign interval = trusted ? head_i.interval : frame_o.fallback;
  assign window = frame_o.external ? frame_o.sync_timeout : '0;
  assign running = status_o.running;

  // FORMAT, AXI, CRC and NOT_READY of the head entry
  always_comb begin
    desc_flags = 4'b0001;
    if (head_valid_i) begin
      unique case (head_i.status)
        DescCrc: desc_flags = 4'b0010;
        DescAxi: desc_flags = 4'b0100;
        DescFormat: desc_flags = 4'b1000;
        default: desc_flags = 4'b0000;
      endcase
    end
  end

  // Aborts as the sequencer sees them, each applied two cycles later. The fired event is in
  // flight up to span - 1 cycles after its slot start, so aborts seen from two cycles before
  // the slot start to span - 3 cycles after it give the ABORTED flag.
  logic inhibit_q;
  logic inhibit_rise;
  logic abort_seen;
  logic [1:0] abort_seen_q;
  logic [1:0] inhibit_rise_q;

  assign inhibit_rise = inhibit_i && !inhibit_q;
  assign abort_seen = abort_i || inhibit_rise;

  // Slots without a record, oldest first
  slot_t [Depth-1:0] queue_q;
  logic [CountW-1:0] queued_q;
  logic [CountW-1:0] ended_q;
  logic [CountW-1:0] pushed;
  logic running_q;
  logic open;
  logic ended_now;
  logic [CountW-1:0] ended;
  logic [CountW-1:0] closed;
  logic [CountW-1:0] queued_d;
  logic [CountW-1:0] open_index;
  slot_t open_slot;

  // The open slot keeps its place in the queue, one lower when the oldest record leaves
  assign open_index = queued_q - 1'b1 - CountW'(record_valid_o);

  always_comb begin
    open_slot = queue_q[queued_q-1'b1];
    if (open_slot.flight != '0) begin
      open_slot.flight = open_slot.flight - 1'b1;
      if (abort_seen) begin
        open_slot.aborted = 1'b1;
      end
      if (inhibit_rise) begin
        open_slot.abort_inhibit = 1'b1;
      end
    end
  end

  // A slot ends when the next one begins, at a frame start or as the frame ends. The
  // end of a frame is seen one cycle late, as the fall of STATUS.RUNNING.
  assign ended = ended_q + CountW'((queued_q > ended_q) && running_q && !running);
  assign open = queued_q > ended;
  assign ended_now = open && (slot_o || (frame_start_o && running));
  assign closed = ended + CountW'(ended_now);
  assign pushed = queued_q - CountW'(record_valid_o);
  assign queued_d = queued_q + CountW'(slot_o) - CountW'(record_valid_o);

  // Last slot of the frame, its interval, and the sync edges of the last two cycles
  logic [WaitW-1:0] since_q;
  logic [WaitW-1:0] limit_q;
  logic first_q;
  logic [TxIntervalW-1:0] gap_q;
  logic sync_q;
  logic [1:0] sync_rise_q;
  logic [WaitW-1:0] gap;
  logic [WaitW-1:0] timeout;
  logic in_window;

  assign gap = WaitW'(gap_q);
  assign timeout = gap + WaitW'(frame_o.sync_timeout);
  assign in_window = frame_o.external && !first_q && running && !abort_i && !frame_start_o &&
                     (since_q > gap) && (since_q < timeout);

  // Slot order, as the fetch relies on it
  logic [TxFrameW-1:0] next_frame_q;
  logic [TxEventW-1:0] next_event_q;
  logic slot_next;
  logic slot_in_frame;

  assign slot_next = (slot_frame_o == next_frame_q) && (slot_event_o == next_event_q);
  assign slot_in_frame = (frame_o.repeats == '0) || (slot_frame_o < frame_o.repeats);

  // A stop lets the current slot run to its boundary, where the frame ends. A stop
  // that acts after the due cycle, while an external slot waits for its sync, ends
  // the frame at once.
  logic stopping_q;
  logic stop_early_q;
  logic abort_q;
  logic stop_end;

  assign stop_end = stop_early_q && !first_q && !abort_q && running_q && !running;

  // Receive trigger owed, and the wait for the next slot
  logic [TrigW-1:0] trig_left_q;
  logic skip_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      queue_q     <= '0;
      queued_q    <= '0;
      ended_q     <= '0;
      running_q   <= 1'b0;
      trig_left_q <= '0;
      skip_q      <= 1'b0;
      since_q     <= '0;
      limit_q     <= '0;
      first_q     <= 1'b1;
      gap_q       <= '0;
      sync_q      <= 1'b0;
      sync_rise_q <= '0;
      inhibit_q      <= 1'b0;
      stopping_q     <= 1'b0;
      stop_early_q   <= 1'b0;
      next_frame_q   <= '0;
      next_event_q   <= '0;
      abort_q        <= 1'b0;
      abort_seen_q   <= '0;
      inhibit_rise_q <= '0;
    end else begin
      running_q      <= running;
      inhibit_q      <= inhibit_i;
      abort_seen_q   <= {abort_seen_q[0], abort_seen};
      inhibit_rise_q <= {inhibit_rise_q[0], inhibit_rise};

      // Queue
      if (record_valid_o) begin
        for (int i = 0; i < Depth - 1; i++) begin
          queue_q[i] <= queue_q[i+1];
        end
      end
      if (slot_o && (pushed < CountW'(Depth))) begin
        queue_q[pushed] <= '{
            frame: slot_frame_o,
            event_no: slot_event_o,
            fired: fire_o,
            rx_trig: rx_flag,
            trusted: trusted,
            inhibited: inhibit_i,
            busy: clamp_pending_i,
            desc_flags: desc_flags,
            aborted: fire_o && (abort_seen_q != '0),
            abort_inhibit: fire_o && (inhibit_rise_q != '0),
            flight: fire_o ? head_i.span - TxSpanW'(3) : '0
        };
      end
      if (open && (queued_q <= CountW'(Depth))) begin
        queue_q[open_index] <= open_slot;
      end
      queued_q <= queued_d;
      ended_q  <= closed - CountW'(record_valid_o && (closed != '0));

      // Trigger
      if (slot_o && rx_flag) begin
        trig_left_q <= TrigW'(frame_o.t0_offset) + TrigW'(TxFireLatency);
        skip_q      <= !fire_o;
      end else if (trig_left_q != '0) begin
        trig_left_q <= trig_left_q - 1'b1;
      end

      // Slot order
      if (frame_start_o) begin
        next_frame_q <= '0;
        next_event_q <= '0;
      end else if (slot_o) begin
        if ((slot_event_o + 1'b1 >= frame_o.events)) begin
          next_frame_q <= slot_frame_o + 1'b1;
          next_event_q <= '0;
        end else begin
          next_event_q <= slot_event_o + 1'b1;
        end
      end

      // Stop
      abort_q <= abort_i;
      if (frame_start_o || !running) begin
        stopping_q   <= 1'b0;
        stop_early_q <= 1'b0;
      end else if (stop_i) begin
        stopping_q   <= 1'b1;
        stop_early_q <= stop_early_q || (since_q < gap) || slot_o;
      end

      // Slot timing
      sync_q      <= sync_i;
      sync_rise_q <= {sync_rise_q[0], sync_i && !sync_q};
      if (frame_start_o) begin
        first_q <= 1'b1;
      end else if (slot_o) begin
        first_q <= 1'b0;
        gap_q   <= interval;
      end

      // Wait
      if (slot_o) begin
        since_q <= WaitW'(1);
        limit_q <= WaitW'(interval) + WaitW'(window) + WaitW'(frame_o.align);
      end else if (frame_start_o) begin
        since_q <= WaitW'(1);
        limit_q <= WaitW'(frame_o.fallback) + WaitW'(window) + WaitW'(frame_o.align) +
                   WaitW'(trig_left_q);
      end else if (since_q != '1) begin
        since_q <= since_q + 1'b1;
      end
    end
  end

  logic slot_internal;
  logic slot_external;
  logic slot_aligned;
  logic sync_starts;

  // Internal mode begins a slot in its due cycle or, with ALIGN, the cycle after. External
  // mode begins it on the cycle after a sync edge of the synchronized level, one more with
  // ALIGN, or at the timeout. A sync edge in the window after the due cycle begins the slot.
  assign slot_internal = (since_q == gap) || (frame_o.align && (since_q == gap + 1'b1));
  assign slot_external = (since_q >= gap) &&
                         (sync_rise_q[0] || (frame_o.align && sync_rise_q[1]) ||
                          (since_q >= timeout));
  assign slot_aligned = !frame_o.align || sample_i;
  assign sync_starts = !in_window || !sync_rise_q[0] || slot_o || (frame_o.align && !sample_i);

  logic record_next;
  logic record_flags;
  logic fired_flags;
  logic skipped_flags;
  logic trig_now;

  assign record_next = (record_o.frame == queue_q[0].frame) &&
                       (record_o.event_no == queue_q[0].event_no) &&
                       (record_o.fired == queue_q[0].fired) &&
                       (record_o.rx_trig == queue_q[0].rx_trig);
  // The flags of the slot start, and a fire exactly when none of them nor SYNC_MISSING is set
  assign record_flags = (record_o.flags[3:0] == queue_q[0].desc_flags) &&
                        (record_o.flags.busy == queue_q[0].busy) &&
                        (record_o.flags.aborted == queue_q[0].aborted) &&
                        (record_o.flags.inhibited ==
                         (queue_q[0].inhibited || queue_q[0].abort_inhibit)) &&
                        (record_o.fired == (queue_q[0].trusted && !queue_q[0].inhibited &&
                                            !queue_q[0].busy && !record_o.flags.sync_missing));
  assign fired_flags = (record_o.flags[3:0] == '0) && !record_o.flags.busy &&
                       !record_o.flags.sync_missing &&
                       (!record_o.flags.inhibited || record_o.flags.aborted);
  assign skipped_flags = record_o.flags[6:0] != '0;
  assign trig_now = trig_left_q == TrigW'(1);

`ifdef NBF_FORMAL
  always_comb begin
    if (rst_ni) begin
      // Records
      assert (queued_q <= CountW'(2));
      assert (!record_valid_o || (queued_q != '0));
      assert (!record_valid_o || (closed != '0));
      assert (!record_valid_o || record_next);
      assert (!record_valid_o || record_flags);
      assert (ended <= CountW'(1));
      assert ((ended == '0) || record_valid_o);
      assert (!record_valid_o || !record_o.fired || fired_flags);
      assert (!record_valid_o || record_o.fired || skipped_flags);

      // Receive trigger
      assert (rx_trig_o == trig_now);
      assert (rx_skip_o == (trig_now && skip_q));
      assert (!slot_o || (trig_left_q == '0));

      // Fire
      assert (!fire_o || slot_o);
      assert (!fire_o || trusted);
      assert (!fire_o || !clamp_pending_i);
      assert (!fire_o || !inhibit_i);

      // Slots
      assert (!slot_o || running);
      assert (!slot_o || !abort_i);
      assert (!running || (since_q <= limit_q));
      assert (!slot_o || first_q || frame_o.external || slot_internal);
      assert (!slot_o || first_q || !frame_o.external || slot_external);
      assert (!slot_o || first_q || slot_aligned);
      assert (sync_starts);
      assert (!slot_o || !stopping_q);
      assert (!slot_o || (slot_next && slot_in_frame && !frame_start_o));
      assert (!stop_end || (since_q == gap + 1'b1));
    end
  end
`else
  // Records
  RecordsAtMostTwo: assert property (@(posedge clk_i) disable iff (!rst_ni) queued_q <= CountW'(2));
  RecordHasSlot: assert property (@(posedge clk_i) disable iff (!rst_ni)
      record_valid_o |-> queued_q != '0);
  RecordAfterEnd: assert property (@(posedge clk_i) disable iff (!rst_ni)
      record_valid_o |-> closed != '0);
  RecordInOrder: assert property (@(posedge clk_i) disable iff (!rst_ni)
      record_valid_o |-> record_next);
  RecordFlags: assert property (@(posedge clk_i) disable iff (!rst_ni)
      record_valid_o |-> record_flags);
  RecordByNextCycle: assert property (@(posedge clk_i) disable iff (!rst_ni)
      ended != '0 |-> ended == CountW'(1) && record_valid_o);
  RecordFiredFlags: assert property (@(posedge clk_i) disable iff (!rst_ni)
      record_valid_o && record_o.fired |-> fired_flags);
  RecordSkippedFlags: assert property (@(posedge clk_i) disable iff (!rst_ni)
      record_valid_o && !record_o.fired |-> skipped_flags);

  // Receive trigger
  TriggerOnTime: assert property (@(posedge clk_i) disable iff (!rst_ni) rx_trig_o == trig_now);
  SkipOnTime: assert property (@(posedge clk_i) disable iff (!rst_ni)
      rx_skip_o == (trig_now && skip_q));
  TriggerBeforeSlot: assert property (@(posedge clk_i) disable iff (!rst_ni)
      slot_o |-> trig_left_q == '0);

  // Fire
  FireAtSlot: assert property (@(posedge clk_i) disable iff (!rst_ni) fire_o |-> slot_o);
  FireTrusted: assert property (@(posedge clk_i) disable iff (!rst_ni) fire_o |-> trusted);
  FireNoClamp: assert property (@(posedge clk_i) disable iff (!rst_ni)
      fire_o |-> !clamp_pending_i);
  FireNoInhibit: assert property (@(posedge clk_i) disable iff (!rst_ni) fire_o |-> !inhibit_i);

  // Slots
  SlotRunning: assert property (@(posedge clk_i) disable iff (!rst_ni) slot_o |-> running);
  SlotNotAtAbort: assert property (@(posedge clk_i) disable iff (!rst_ni) slot_o |-> !abort_i);
  SlotInTime: assert property (@(posedge clk_i) disable iff (!rst_ni)
      running |-> since_q <= limit_q);
  SlotInternalDue: assert property (@(posedge clk_i) disable iff (!rst_ni)
      slot_o && !first_q && !frame_o.external |-> slot_internal);
  SlotExternalSync: assert property (@(posedge clk_i) disable iff (!rst_ni)
      slot_o && !first_q && frame_o.external |-> slot_external);
  SlotOnGrid: assert property (@(posedge clk_i) disable iff (!rst_ni)
      slot_o && !first_q |-> slot_aligned);
  SyncStartsSlot: assert property (@(posedge clk_i) disable iff (!rst_ni) sync_starts);
  SlotsInOrder: assert property (@(posedge clk_i) disable iff (!rst_ni)
      slot_o |-> slot_next && slot_in_frame && !frame_start_o);
  NoSlotAfterStop: assert property (@(posedge clk_i) disable iff (!rst_ni) slot_o |-> !stopping_q);
  StopEndsAtBoundary: assert property (@(posedge clk_i) disable iff (!rst_ni)
      stop_end |-> since_q == gap + 1'b1);
`endif

endmodule
