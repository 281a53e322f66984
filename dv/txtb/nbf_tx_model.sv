// Cycle model of the transmit beamformer: frames, slots, fetch, array, triggers and records
class nbf_tx_model;
  typedef struct {
    longint at;
    bit skip;
  } trig_t;

  typedef struct {
    longint at;
    bit inhibit;
  } abort_t;

  int nch;
  nbf_tx_axi_mem mem;
  nbf_tx_regs_model regs;
  nbf_tx_array_model array;

  // Frame and slot
  bit running;
  bit waiting;
  bit stopping;
  bit final_slot;
  bit commit_pending;
  tx_frame_t frame;
  longint frame_start;
  longint seq;
  longint slot_start;
  longint due;
  bit defer;
  bit defer_missing;
  bit slot_open;
  nbf_tx_rec_t open_rec;
  bit inflight;
  longint inflight_end;
  longint last_trig;
  trig_t trigs[$];
  abort_t aborts[$];
  longint irq_inhibit_at[$];
  bit allowed[longint];
  int action_next;
  bit [31:0] current;
  bit current_known;

  // Inputs remembered across cycles
  bit sync_prev;
  bit inhibit_prev;
  bit inhibit_ring[8];

  // Fetch
  nbf_tx_entry entries[longint];
  longint fetch_next;
  bit fetch_stopped;
  bit ar_pending;
  bit burst_out;
  nbf_tx_entry burst;
  int burst_beats;
  bit burst_error;
  bit cond_hist[3];
  bit late_reported;
  bit arvalid_prev;
  bit ar_taken_prev;

  // Expected outputs of the cycle just stepped
  bit [1:0] level[64];
  bit rx_trig;
  bit rx_skip;

  // What happened, for the tests
  nbf_tx_rec_t records[$];
  nbf_tx_rec_t slots[$];
  longint frame_starts[$];
  longint frame_ends[$];
  longint early_syncs[$];
  nbf_tx_entry fetched[$];
  longint aborts_applied[$];
  int stray_beats;
  int bursts;
  int drained_bursts;
  int fetch_errors;
  bit verbose;
  longint now;

  function new(int nch, nbf_tx_axi_mem mem);
    this.nch = nch;
    this.mem = mem;
    regs = new();
    array = new(nch);
    reset();
  endfunction

  function void reset();
    regs.reset();
    array.reset();
    running = 0;
    waiting = 0;
    stopping = 0;
    final_slot = 0;
    commit_pending = 0;
    frame = regs.committed;
    seq = 0;
    defer = 0;
    slot_open = 0;
    inflight = 0;
    last_trig = -1;
    trigs.delete();
    aborts.delete();
    irq_inhibit_at.delete();
    allowed.delete();
    action_next = 0;
    current = 0;
    current_known = 1;
    sync_prev = 0;
    inhibit_prev = 0;
    foreach (inhibit_ring[i]) inhibit_ring[i] = 0;
    entries.delete();
    fetch_next = 0;
    fetch_stopped = 1;
    ar_pending = 0;
    burst_out = 0;
    burst = null;
    foreach (cond_hist[i]) cond_hist[i] = 0;
    late_reported = 0;
    arvalid_prev = 0;
    ar_taken_prev = 0;
    foreach (level[e]) level[e] = 0;
    rx_trig = 0;
    rx_skip = 0;
  endfunction

  function void note(string msg);
    if (verbose) nbf_tx_log::info($sformatf("model %0d: %s", now, msg));
  endfunction

  function void fetch_error(string msg);
    fetch_errors++;
    nbf_tx_log::error($sformatf("cycle %0d: %s", now, msg));
  endfunction

  // Frame arithmetic
  function bit has_event(longint j);
    return frame.repeats == 0 || j < longint'(frame.events) * longint'(frame.repeats);
  endfunction

  function bit [15:0] event_of(longint j);
    return 16'(j % longint'(frame.events));
  endfunction

  function bit [15:0] frame_of(longint j);
    return 16'(j / longint'(frame.events));
  endfunction

  function bit [31:0] addr_of(longint j);
    return {frame.base, 8'd0} + 32'(event_of(j)) * {frame.stride, 8'd0};
  endfunction

  function bit inhibit_at(longint c);
    return inhibit_ring[c&7];
  endfunction

  // Records
  function void close_record(longint c);
    if (!slot_open) return;
    open_rec.done = c;
    records.push_back(open_rec);
    regs.record(open_rec);
    slot_open = 0;
    note($sformatf("record frame %0d event %0d fired %0b rx %0b flags 0x%02h", open_rec.frame,
                   open_rec.event_no, open_rec.fired, open_rec.rx, open_rec.flags));
  endfunction

  // Fetch buffer
  function void drop_entries(bit stop_fetching);
    entries.delete();
    if (burst != null) burst.drained = 1;
    fetch_stopped = stop_fetching;
  endfunction

  function void start_frame(longint c);
    close_record(c);
    frame = regs.committed;
    running = 1;
    waiting = 1;
    stopping = 0;
    final_slot = 0;
    commit_pending = 0;
    defer = 0;
    frame_start = c;
    seq = 0;
    current = 0;
    current_known = 1;
    drop_entries(0);
    fetch_next = 0;
    frame_starts.push_back(c);
    note($sformatf("frame starts: events %0d repeats %0d external %0b align %0b fallback %0d",
                   frame.events, frame.repeats, frame.external, frame.align, frame.fallback));
  endfunction

  function void end_frame(longint c);
    close_record(c);
    running = 0;
    waiting = 0;
    stopping = 0;
    final_slot = 0;
    defer = 0;
    current_known = 0;
    drop_entries(1);
    frame_ends.push_back(c);
    note("frame ends");
    if (commit_pending) start_frame(c);
    else regs.frame_done();
  endfunction

  function void early_sync(longint c);
    early_syncs.push_back(c);
    regs.sync_early();
    note("early sync");
  endfunction

  function void begin_slot(longint c, bit missing);
    nbf_tx_entry e = entries.exists(seq) ? entries[seq] : null;
    bit ready = e != null && e.arrived && e.rlast_at <= c - 2;
    bit trusted;
    bit [7:0] flags = 0;
    int interval;
    bit rx;

    if (!ready) flags[0] = 1;
    else if (e.info.outcome == DescCrc) flags[1] = 1;
    else if (e.info.outcome == DescAxi) flags[2] = 1;
    else if (e.info.outcome == DescFormat) flags[3] = 1;
    if (inhibit_at(c - 2)) flags[4] = 1;
    if (array.clamp_pending(c)) flags[5] = 1;
    if (missing) flags[6] = 1;
    trusted = ready && e.info.outcome == DescGood;
    interval = trusted ? e.info.interval : int'(frame.fallback);
    rx = trusted ? e.info.rx_trig : frame.rx_trig_default;

    close_record(c);
    open_rec.frame = frame_of(seq);
    open_rec.event_no = event_of(seq);
    open_rec.fired = flags == 0;
    open_rec.rx = rx;
    open_rec.flags = flags;
    open_rec.start = c;
    open_rec.done = -1;
    open_rec.seq = seq;
    slot_open = 1;
    slots.push_back(open_rec);
    note($sformatf("slot frame %0d event %0d flags 0x%02h interval %0d%s", open_rec.frame,
                   open_rec.event_no, flags, interval, ready ? "" : " not ready"));

    if (rx) begin
      trig_t t;
      t.at = c + TxFireLatency + longint'(frame.t0_offset);
      t.skip = flags != 0;
      trigs.push_back(t);
      last_trig = t.at;
    end
    if (flags == 0) begin
      array.fire(c, e.info);
      inflight = 1;
      inflight_end = c + e.info.span - 1;
    end

    if (e != null) entries.delete(seq);
    if (fetch_next <= seq) fetch_next = seq + 1;
    slot_start = c;
    due = c + interval;
    seq++;
    waiting = 0;
    if (!has_event(seq)) final_slot = 1;
    current = {frame_of(seq), event_of(seq)};
  endfunction

  function void start_or_commit(longint c, bit missing);
    if (commit_pending) start_frame(c);
    else begin_slot(c, missing);
  endfunction

  function void candidate(longint c, bit missing, bit sample, bit align_exempt);
    if (frame.align && !sample && !align_exempt) begin
      defer = 1;
      defer_missing = missing;
      return;
    end
    start_or_commit(c, missing);
  endfunction

  // Slot due at d, in either mode
  function void due_slot(longint c, longint d, bit first, bit sample);
    bit a = allowed.exists(c);
    if (!frame.external) begin
      if (c == d) candidate(c, 0, sample, 0);
      return;
    end
    if (c < d) begin
      if (a && !first) early_sync(c);
    end else if (c < d + longint'(frame.sync_timeout)) begin
      if (a) candidate(c, 0, sample, 0);
    end else if (c == d + longint'(frame.sync_timeout)) begin
      if (a) early_sync(c);
      candidate(c, 1, sample, 0);
    end
  endfunction

  function void slot_logic(longint c, bit sample);
    if (defer) begin
      defer = 0;
      start_or_commit(c, defer_missing);
      return;
    end
    if (waiting) begin
      nbf_tx_entry e = entries.exists(0) ? entries[0] : null;
      longint fb_at = frame_start + longint'(frame.fallback);
      if (e != null && e.arrived && e.rlast_at + 2 <= fb_at) begin
        longint d = e.rlast_at + 2;
        if (d <= last_trig) d = last_trig + 1;
        due_slot(c, d, 1, sample);
      end else begin
        if (fb_at <= last_trig) fb_at = last_trig + 1;
        if (c == fb_at) candidate(c, 0, sample, 1);
      end
      return;
    end
    if (final_slot || stopping) begin
      if (frame.external && allowed.exists(c) && c < due) early_sync(c);
      if (c >= due) end_frame(c);
      return;
    end
    due_slot(c, due, 0, sample);
  endfunction

  // CTRL actions one cycle after their write
  function void ctrl_abort(longint c);
    note("abort");
    if (running) begin
      if (inflight && slot_open && open_rec.fired && c + 2 <= inflight_end) open_rec.flags[7] = 1;
      commit_pending = 0;
      end_frame(c);
    end
    commit_pending = 0;
    inflight = 0;
    drop_entries(1);
    begin
      abort_t a;
      a.at = c + 2;
      a.inhibit = 0;
      aborts.push_back(a);
    end
  endfunction

  function void ctrl_stop(longint c);
    if (!running) return;
    note("stop");
    commit_pending = 0;
    if (waiting || c >= due) begin
      end_frame(c);
      return;
    end
    stopping = 1;
    drop_entries(1);
  endfunction

  function void ctrl_commit(longint c);
    note("commit");
    if (running) commit_pending = 1;
    else if (regs.enable) start_frame(c);
  endfunction

  function void apply_aborts(longint c);
    // An inhibit abort can be queued ahead of a CTRL abort that applies sooner
    for (int j = 0; j < aborts.size(); j++) begin
      abort_t a = aborts[j];
      if (a.at > c) continue;
      aborts.delete(j);
      j--;
      array.abort(c, int'(frame.abort_clamp));
      aborts_applied.push_back(c);
      if (a.inhibit && inflight && c <= inflight_end && slot_open && open_rec.fired) begin
        open_rec.flags[7] = 1;
        open_rec.flags[4] = 1;
      end
      inflight = 0;
      note($sformatf("abort applied%s", a.inhibit ? " (inhibit)" : ""));
    end
    if (inflight && c > inflight_end) inflight = 0;
  endfunction

  // Descriptor requests
  function void fetch_check(longint c, const ref nbf_tx_sample_t s);
    bit rise = s.arvalid === 1'b1 && (!arvalid_prev || ar_taken_prev);
    bit cond = running && !fetch_stopped && entries.num() < 2 && !ar_pending && !burst_out &&
        has_event(fetch_next);
    bit ends_now = burst_out && s.rvalid && s.rready === 1'b1 && s.rlast;
    bit cond_now = running && !fetch_stopped && entries.num() < 2 && !ar_pending &&
        (!burst_out || ends_now) && has_event(fetch_next);
    cond_hist[2] = cond_hist[1];
    cond_hist[1] = cond_hist[0];
    cond_hist[0] = cond;

    if (rise) begin
      nbf_tx_entry e = new();
      bit [31:0] expected = addr_of(fetch_next);
      if (ar_pending || (burst_out && !ends_now))
        fetch_error($sformatf("AR at 0x%08h while a burst is outstanding", s.araddr));
      else if (!(cond_now || cond_hist[1] || cond_hist[2]))
        fetch_error($sformatf(
                    "AR at 0x%08h not allowed (running %0b, stopped %0b, entries %0d, next %0d)",
                    s.araddr, running, fetch_stopped, entries.num(), fetch_next));
      else if (s.araddr !== expected)
        fetch_error($sformatf("AR at 0x%08h, expected descriptor %0d at 0x%08h", s.araddr,
                              fetch_next, expected));
      if (s.arlen !== 8'd21 || s.arsize !== 3'd3 || s.arburst !== 2'b01 || s.arid !== 1'b0)
        fetch_error($sformatf("AR arlen %0d arsize %0d arburst %0d arid %0b", s.arlen, s.arsize,
                              s.arburst, s.arid));
      e.seq = fetch_next;
      e.addr = s.araddr;
      e.started = c;
      bursts++;
      if (running && !fetch_stopped && s.araddr === expected) begin
        entries[fetch_next] = e;
        fetched.push_back(e);
        fetch_next++;
      end else begin
        e.drained = 1;
      end
      burst = e;
      ar_pending = 1;
      late_reported = 0;
      note($sformatf("AR descriptor %0d at 0x%08h", e.seq, e.addr));
    end else if (cond_hist[0] && cond_hist[1] && cond_hist[2] && !late_reported) begin
      fetch_error($sformatf("no AR within 2 cycles for descriptor %0d", fetch_next));
      late_reported = 1;
    end
  endfunction

  function void axi_inputs(longint c, const ref nbf_tx_sample_t s);
    arvalid_prev = s.arvalid === 1'b1;
    ar_taken_prev = s.arvalid === 1'b1 && s.arready;
    if (s.rvalid && s.rready === 1'b1) begin
      if (!burst_out) stray_beats++;
      else begin
        burst_beats++;
        if (s.rresp[1]) burst_error = 1;
        if (s.rlast) begin
          nbf_tx_entry e = burst;
          burst_out = 0;
          burst = null;
          if (e.drained) drained_bursts++;
          else begin
            bit [63:0] w[22];
            for (int j = 0; j < 22; j++) w[j] = mem.peek(e.addr + 32'(8 * j));
            e.arrived = 1;
            e.rlast_at = c;
            e.info = nbf_tx_desc_info::check(w, burst_beats, burst_error, frame,
                                             int'(event_of(e.seq)), nch);
            note($sformatf("descriptor %0d arrives: %s", e.seq, e.info.reason));
          end
        end
      end
    end
    if (s.arvalid === 1'b1 && s.arready && ar_pending) begin
      ar_pending = 0;
      burst_out = 1;
      burst_beats = 0;
      burst_error = 0;
    end
  endfunction

  // One cycle out of reset: decisions of cycle c, its outputs, then its inputs
  function void step(longint c, const ref nbf_tx_sample_t s);
    int act;
    now = c;
    if (!s.block_rst_n) begin
      if (running || array.busy(c) || trigs.size() > 0) note("reset");
      reset();
      regs.end_cycle(c);
      return;
    end

    // STATUS and CURRENT of this cycle, from the sequencer state it begins with
    regs.status = 0;
    regs.status[TxStatusRunning] = running;
    regs.status[TxStatusInhibit] = inhibit_at(c - 2);
    regs.status[TxStatusCommitPending] = commit_pending;
    regs.status[TxStatusWaiting] = waiting;
    regs.current = current;
    regs.current_known = current_known;

    act = action_next;
    action_next = 0;
    if (act == 3) ctrl_abort(c);
    apply_aborts(c);
    regs.status[TxStatusArrayBusy] = array.busy(c);
    if (running) slot_logic(c, s.sample);
    if (act == 2) ctrl_stop(c);
    if (act == 1) ctrl_commit(c);
    allowed.delete(c);

    // Outputs
    for (int e = 0; e < nch; e++) level[e] = array.level(e, c);
    rx_trig = 0;
    rx_skip = 0;
    while (trigs.size() > 0 && trigs[0].at <= c) begin
      trig_t t = trigs.pop_front();
      rx_trig = 1;
      rx_skip = t.skip;
    end

    // Inputs
    fetch_check(c, s);
    regs.status[TxStatusFetchBusy] = ar_pending || burst_out;
    axi_inputs(c, s);
    if (s.sync && !sync_prev) allowed[c+TxSyncLatency] = 1;
    sync_prev = s.sync;
    if (s.inhibit && !inhibit_prev) begin
      abort_t a;
      a.at = c + TxInhibitLatency;
      a.inhibit = 1;
      aborts.push_back(a);
      irq_inhibit_at.push_back(c + 2);
    end
    inhibit_prev = s.inhibit;
    inhibit_ring[c&7] = s.inhibit;
    while (irq_inhibit_at.size() > 0 && irq_inhibit_at[0] <= c) begin
      void'(irq_inhibit_at.pop_front());
      regs.raise(IrqInhibit);
    end
    if (s.psel && s.penable && s.pready === 1'b1) begin
      if (s.pwrite) begin
        if (nbf_tx_regs_model::kind(s.paddr) >= 2) action_next = regs.write(s.paddr, s.pwdata, s.pstrb);
      end else begin
        regs.read(s.paddr);
      end
    end
    regs.end_cycle(c);
  endfunction

  // Counts over the records
  function int count_flag(int b);
    int n = 0;
    foreach (records[j]) if (records[j].flags[b]) n++;
    return n;
  endfunction

  function int count_fired();
    int n = 0;
    foreach (records[j]) if (records[j].fired) n++;
    return n;
  endfunction
endclass
