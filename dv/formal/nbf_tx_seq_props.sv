// Sequencer properties: records, receive trigger, fire decision and slot progress
//
// We follow the sequencer from its ports alone. A queue holds the slots that
// have begun without a record, a counter replays the receive trigger owed by
// the last slot, and a second counter bounds the wait for the next slot from
// the settings of the running frame. The proof harness and the transmit
// testbench both bind this module, with NBF_FORMAL selecting the immediate
// assertions that the proof tools take.
module nbf_tx_seq_props
  import nbf_tx_pkg::*;
(
    input logic                         clk_i,
    input logic                         rst_ni,
    input logic                         abort_i,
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
  } slot_t;

  // Slot outcome as the specification gives it
  logic trusted;
  logic rx_flag;
  logic [TxIntervalW-1:0] interval;
  logic [TxIntervalW-1:0] window;
  logic running;

  assign trusted = head_valid_i && (head_i.status == DescGood);
  assign rx_flag = trusted ? head_i.rx_trig : frame_o.rx_trig_default;
  assign interval = trusted ? head_i.interval : frame_o.fallback;
  assign window = frame_o.external ? frame_o.sync_timeout : '0;
  assign running = status_o.running;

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

  // A slot ends when the next one begins, at a frame start or as the frame ends. The
  // end of a frame is seen one cycle late, as the fall of STATUS.RUNNING.
  assign ended = ended_q + CountW'((queued_q > ended_q) && running_q && !running);
  assign open = queued_q > ended;
  assign ended_now = open && (slot_o || (frame_start_o && running));
  assign closed = ended + CountW'(ended_now);
  assign pushed = queued_q - CountW'(record_valid_o);
  assign queued_d = queued_q + CountW'(slot_o) - CountW'(record_valid_o);

  // Receive trigger owed, and the wait for the next slot
  logic [TrigW-1:0] trig_left_q;
  logic skip_q;
  logic [WaitW-1:0] since_q;
  logic [WaitW-1:0] limit_q;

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
    end else begin
      running_q <= running;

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
            rx_trig: rx_flag
        };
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

  logic record_next;
  logic fired_flags;
  logic skipped_flags;
  logic trig_now;

  assign record_next = (record_o.frame == queue_q[0].frame) &&
                       (record_o.event_no == queue_q[0].event_no) &&
                       (record_o.fired == queue_q[0].fired) &&
                       (record_o.rx_trig == queue_q[0].rx_trig);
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
`endif

endmodule
