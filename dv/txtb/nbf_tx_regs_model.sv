// Register file of the model: settings, records, counters, error log and interrupt
class nbf_tx_regs_model;
  typedef struct {
    bit [15:0] frame;
    bit [15:0] event_no;
    bit fired;
    bit [7:0] flags;
  } log_entry_t;

  typedef struct {
    longint from;
    nbf_tx_view_t view;
  } view_at_t;

  // Settings and CTRL
  bit [31:0] base;
  bit [31:0] stride;
  bit [31:0] events;
  bit [31:0] repeats;
  bit [31:0] t0_offset;
  bit [31:0] dead_time;
  bit [31:0] max_on;
  bit [31:0] abort_clamp;
  bit [31:0] fallback;
  bit [31:0] sync_timeout;
  bit [31:0] rx_trig_default;
  bit [31:0] irq_enable;
  bit enable;
  bit external;
  bit align;
  tx_frame_t committed;

  // Records and statistics
  bit [31:0] counters[11];
  bit [31:0] irq_status;
  bit [31:0] last_status;
  bit [31:0] last_event;
  log_entry_t log[$];
  bit overflow;
  bit [15:0] lost;

  // STATUS and CURRENT of the cycle being stepped
  bit [5:0] status;
  bit [31:0] current;
  bit current_known;

  // What happens in the cycle being stepped
  bit [7:0] irq_now;
  bit [10:0] count_now;
  log_entry_t log_now[$];
  bit pop_now;
  bit counter_clear_now;
  bit log_clear_now;
  bit [7:0] irq_clear_now;
  bit irq_enable_written;
  bit [31:0] irq_enable_now;

  // Records, early syncs and frame ends reach the register file from a flop of the
  // sequencer, so the ones taken in a cycle act in the next
  nbf_tx_rec_t rec_next[$];
  nbf_tx_rec_t rec_arriving[$];
  bit sync_early_next;
  bit sync_early_arriving;
  bit frame_done_next;
  bit frame_done_arriving;
  bit log_held_before;

  view_at_t history[$];
  int counted[11];
  int records;
  int flagged;
  int lost_records;

  function new();
    reset();
  endfunction

  function void reset();
    base = 0;
    stride = 32'h100;
    events = 1;
    repeats = 1;
    t0_offset = 0;
    dead_time = 1;
    max_on = 2047;
    abort_clamp = 8;
    fallback = 4096;
    sync_timeout = 32'h10000;
    rx_trig_default = 1;
    irq_enable = 0;
    enable = 0;
    external = 0;
    align = 0;
    committed = effective();
    foreach (counters[i]) counters[i] = 0;
    irq_status = 0;
    last_status = 0;
    last_event = 0;
    log.delete();
    overflow = 0;
    lost = 0;
    status = 0;
    current = 0;
    current_known = 1'b1;
    rec_next.delete();
    rec_arriving.delete();
    sync_early_next = 0;
    sync_early_arriving = 0;
    frame_done_next = 0;
    frame_done_arriving = 0;
    log_held_before = 0;
    begin_cycle();
  endfunction

  // Committed values as a commit takes them
  function tx_frame_t effective();
    tx_frame_t f;
    int unsigned fb;
    int unsigned floor_t0;
    f.external = external;
    f.align = align;
    f.base = base[31:8];
    f.stride = stride[31:8];
    f.events = events[15:0] == 0 ? 16'd1 : events[15:0];
    f.repeats = repeats[15:0];
    f.t0_offset = t0_offset[15:0];
    f.dead_time = dead_time[3:0] == 0 ? 4'd1 : dead_time[3:0];
    f.max_on = max_on[10:0];
    f.abort_clamp = abort_clamp[5:0];
    fb = fallback[23:0];
    floor_t0 = 32'd5 + t0_offset[15:0];
    if (fb < 256) fb = 256;
    if (fb < floor_t0) fb = floor_t0;
    f.fallback = 24'(fb);
    f.sync_timeout = sync_timeout[23:0] == 0 ? 24'd1 : sync_timeout[23:0];
    f.rx_trig_default = rx_trig_default[0];
    return f;
  endfunction

  function void begin_cycle();
    irq_now = 0;
    count_now = 0;
    log_now.delete();
    pop_now = 0;
    counter_clear_now = 0;
    log_clear_now = 0;
    irq_clear_now = 0;
    irq_enable_written = 0;
  endfunction

  // Events from the sequencer
  function void raise(tx_irq_e b);
    irq_now[b] = 1'b1;
  endfunction

  function void count(tx_counter_e c);
    count_now[c] = 1'b1;
  endfunction

  function void record(nbf_tx_rec_t r);
    rec_next.push_back(r);
  endfunction

  function void sync_early();
    sync_early_next = 1'b1;
  endfunction

  function void frame_done();
    frame_done_next = 1'b1;
  endfunction

  function void take_record(nbf_tx_rec_t r);
    bit skipped = !r.fired;
    records++;
    last_status = {1'b1, 21'd0, r.rx, r.fired, r.flags};
    last_event = {r.frame, r.event_no};
    count(r.fired ? CntFired : CntSkipped);
    for (int b = 0; b < 8; b++) begin
      if (r.flags[b]) count(tx_counter_e'(2 + b));
    end
    if (skipped) raise(IrqSkipped);
    if (r.flags[3:1] != 0) raise(IrqDescError);
    if (r.flags[7]) raise(IrqAborted);
    if (r.flags != 0) begin
      log_entry_t e;
      e.frame = r.frame;
      e.event_no = r.event_no;
      e.fired = r.fired;
      e.flags = r.flags;
      log_now.push_back(e);
      flagged++;
    end
  endfunction

  // Address decode: 0 unmapped, 1 read-only, 2 read-write, 3 write-only
  static function int kind(bit [11:0] addr);
    bit [11:0] a = {addr[11:2], 2'b00};
    case (a)
      TxRegId, TxRegVersion, TxRegStatus, TxRegLastStatus, TxRegLastEvent, TxRegCurrent,
      TxRegErrLogHead, TxRegErrLogPop, TxRegErrLogStatus:
      return 1;
      TxRegCtrl, TxRegFrameBase, TxRegFrameStride, TxRegFrameEvents, TxRegFrameRepeat,
      TxRegT0Offset, TxRegDeadTime, TxRegMaxOn, TxRegAbortClamp, TxRegFallback,
      TxRegSyncTimeout, TxRegRxTrigDefault, TxRegIrqStatus, TxRegIrqEnable:
      return 2;
      TxRegCounterClear: return 3;
      default: begin
        if (a >= TxRegCntBase && a <= TxRegCntBase + 12'h028) return 1;
        return 0;
      end
    endcase
  endfunction

  // Registers whose value changes only with APB writes
  function bit exact(bit [11:0] addr, output bit [31:0] value);
    bit [11:0] a = {addr[11:2], 2'b00};
    exact = 1'b1;
    case (a)
      TxRegId: value = TxIdValue;
      TxRegVersion: value = TxVersionValue;
      TxRegCtrl: value = {26'd0, align, external, 3'd0, enable};
      TxRegFrameBase: value = {base[31:8], 8'd0};
      TxRegFrameStride: value = {stride[31:8], 8'd0};
      TxRegFrameEvents: value = {16'd0, events[15:0]};
      TxRegFrameRepeat: value = {16'd0, repeats[15:0]};
      TxRegT0Offset: value = {16'd0, t0_offset[15:0]};
      TxRegDeadTime: value = {28'd0, dead_time[3:0]};
      TxRegMaxOn: value = {21'd0, max_on[10:0]};
      TxRegAbortClamp: value = {26'd0, abort_clamp[5:0]};
      TxRegFallback: value = {8'd0, fallback[23:0]};
      TxRegSyncTimeout: value = {8'd0, sync_timeout[23:0]};
      TxRegRxTrigDefault: value = {31'd0, rx_trig_default[0]};
      TxRegIrqEnable: value = {24'd0, irq_enable[7:0]};
      TxRegCounterClear: value = 0;
      default: begin
        value = 0;
        exact = 1'b0;
      end
    endcase
  endfunction

  // Register that follows the sequencer, read from a view
  static function bit [31:0] from_view(nbf_tx_view_t v, bit [11:0] addr);
    bit [11:0] a = {addr[11:2], 2'b00};
    case (a)
      TxRegStatus: return v.status;
      TxRegLastStatus: return v.last_status;
      TxRegLastEvent: return v.last_event;
      TxRegCurrent: return v.current;
      TxRegErrLogHead: return v.errlog_head;
      TxRegErrLogPop: return v.errlog_pop;
      TxRegErrLogStatus: return v.errlog_status;
      TxRegIrqStatus: return v.irq_status;
      default: begin
        if (a >= TxRegCntBase && a <= TxRegCntBase + 12'h028) return v.counters[(a-TxRegCntBase)/4];
        return 0;
      end
    endcase
  endfunction

  // Fields of a view that the specification leaves open
  static function bit view_known(nbf_tx_view_t v, bit [11:0] addr);
    bit [11:0] a = {addr[11:2], 2'b00};
    if (a == TxRegCurrent) return v.current_known;
    if (a == TxRegErrLogHead) return v.errlog_status[4:0] != 0;
    return 1'b1;
  endfunction

  function nbf_tx_view_t view();
    nbf_tx_view_t v;
    v.status = {26'd0, status};
    v.last_status = last_status;
    v.last_event = last_event;
    v.current = current;
    v.current_known = current_known;
    v.errlog_head = log.size() > 0 ? {log[0].frame, log[0].event_no} : 32'd0;
    v.errlog_pop = log.size() > 0 ? {1'b1, 22'd0, log[0].fired, log[0].flags} : 32'd0;
    v.errlog_status = {lost, 7'd0, overflow, 3'd0, 5'(log.size())};
    v.irq_status = irq_status;
    v.counters = counters;
    v.irq = (irq_status[7:0] & irq_enable[7:0]) != 0;
    return v;
  endfunction

  // APB write whose access phase completes in this cycle; returns the CTRL action
  // (0 none, 1 commit, 2 stop, 3 abort)
  function int write(bit [11:0] addr, bit [31:0] data, bit [3:0] strb);
    bit [11:0] a = {addr[11:2], 2'b00};
    bit [31:0] m;
    for (int b = 0; b < 4; b++) m[8*b+:8] = {8{strb[b]}};
    write = 0;
    case (a)
      TxRegCtrl:
      if (strb[0]) begin
        bit was = enable;
        enable = data[TxCtrlEnable];
        external = data[TxCtrlExternal];
        align = data[TxCtrlAlign];
        if (data[TxCtrlCommit]) committed = effective();
        if (data[TxCtrlAbort] || (was && !enable)) write = 3;
        else if (data[TxCtrlStop]) write = 2;
        else if (data[TxCtrlCommit]) write = 1;
      end
      TxRegFrameBase: base = (base & ~m) | (data & m & 32'hFFFF_FF00);
      TxRegFrameStride: stride = (stride & ~m) | (data & m & 32'hFFFF_FF00);
      TxRegFrameEvents: events = (events & ~m) | (data & m & 32'hFFFF);
      TxRegFrameRepeat: repeats = (repeats & ~m) | (data & m & 32'hFFFF);
      TxRegT0Offset: t0_offset = (t0_offset & ~m) | (data & m & 32'hFFFF);
      TxRegDeadTime: dead_time = (dead_time & ~m) | (data & m & 32'hF);
      TxRegMaxOn: max_on = (max_on & ~m) | (data & m & 32'h7FF);
      TxRegAbortClamp: abort_clamp = (abort_clamp & ~m) | (data & m & 32'h3F);
      TxRegFallback: fallback = (fallback & ~m) | (data & m & 32'hFF_FFFF);
      TxRegSyncTimeout: sync_timeout = (sync_timeout & ~m) | (data & m & 32'hFF_FFFF);
      TxRegRxTrigDefault: rx_trig_default = (rx_trig_default & ~m) | (data & m & 32'h1);
      TxRegIrqStatus: irq_clear_now = data[7:0] & m[7:0];
      TxRegIrqEnable: begin
        irq_enable_written = 1'b1;
        irq_enable_now = (irq_enable & ~m) | (data & m & 32'hFF);
      end
      TxRegCounterClear:
      if (strb[0]) begin
        counter_clear_now = data[0];
        log_clear_now = data[1];
      end
      default: ;
    endcase
  endfunction

  // A read pops only an entry it returns, and it returns the log of its setup phase
  function void read(bit [11:0] addr);
    if ({addr[11:2], 2'b00} == TxRegErrLogPop && log_held_before) pop_now = 1'b1;
  endfunction

  // The view of cycle c goes into the history, then everything the register file
  // takes in cycle c lands at the edge that ends it
  function void end_cycle(longint c);
    nbf_tx_view_t v = view();
    if (history.size() == 0 || !same(v, history[$].view)) begin
      view_at_t h;
      h.from = c;
      h.view = v;
      history.push_back(h);
      while (history.size() > 64) void'(history.pop_front());
    end
    log_held_before = log.size() > 0;

    foreach (rec_arriving[j]) take_record(rec_arriving[j]);
    if (sync_early_arriving) begin
      count(CntSyncEarly);
      raise(IrqSyncEarly);
    end
    if (frame_done_arriving) raise(IrqFrameDone);
    rec_arriving = rec_next;
    rec_next.delete();
    sync_early_arriving = sync_early_next;
    sync_early_next = 0;
    frame_done_arriving = frame_done_next;
    frame_done_next = 0;

    for (int i = 0; i < 11; i++) begin
      if (count_now[i]) counted[i]++;
      if (counter_clear_now) counters[i] = count_now[i] ? 32'd1 : 32'd0;
      else if (count_now[i] && counters[i] != 32'hFFFF_FFFF) begin
        counters[i]++;
        if (counters[i] == 32'hFFFF_FFFF) irq_now[IrqCounterSat] = 1'b1;
      end
    end
    if (pop_now && log.size() > 0) void'(log.pop_front());
    if (log_clear_now) begin
      log.delete();
      overflow = 1'b0;
      lost = 0;
    end
    foreach (log_now[j]) begin
      if (log.size() < 16) log.push_back(log_now[j]);
      else begin
        overflow = 1'b1;
        if (lost != 16'hFFFF) lost++;
        lost_records++;
        irq_now[IrqLogOverflow] = 1'b1;
      end
    end
    irq_status = (irq_status & ~{24'd0, irq_clear_now}) | {24'd0, irq_now};
    if (irq_enable_written) irq_enable = irq_enable_now;
    begin_cycle();
  endfunction

  static function bit same(nbf_tx_view_t a, nbf_tx_view_t b);
    if (a.status != b.status || a.last_status != b.last_status || a.last_event != b.last_event)
      return 0;
    if (a.current != b.current || a.current_known != b.current_known) return 0;
    if (a.errlog_head != b.errlog_head || a.errlog_pop != b.errlog_pop) return 0;
    if (a.errlog_status != b.errlog_status || a.irq_status != b.irq_status || a.irq != b.irq)
      return 0;
    foreach (a.counters[i]) if (a.counters[i] != b.counters[i]) return 0;
    return 1;
  endfunction

  // The view that held in cycle c, if the history still has it
  function bit view_at(longint c, output nbf_tx_view_t v);
    for (int j = history.size() - 1; j >= 0; j--) begin
      if (history[j].from <= c) begin
        v = history[j].view;
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction
endclass
