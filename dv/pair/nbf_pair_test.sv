// Frames of both blocks linked by the receive trigger, with inhibit, bad descriptors and syncs

class nbf_pair_test;
  localparam int SyncLatency = 3;
  localparam int InhibitLatency = 4;
  // Cycles from the start of the external frame to its first sync. Event 0's descriptor is ready
  // long before, at a read latency of 64 cycles.
  localparam int FirstSync = 400;
  localparam bit [1:0] Slverr = 2'b10;

  virtual nbf_ctl_if ctl;
  virtual nbf_ctl_if tx_ctl;
  virtual nbf_pair_if pair;
  virtual nbf_apb_if tx_apb_vif;
  virtual nbf_axi_if tx_axi_vif;
  virtual nbf_edge_if tx_edges;
  string name;
  int seed;
  int tx_nch;
  nbf_rng rng;
  nbf_model model;
  nbf_adc_driver adc;
  nbf_apb_driver rx_apb;
  nbf_apb_driver tx_apb;
  nbf_axi_mem rx_mem;
  nbf_axi_mem tx_mem;
  nbf_pair_monitor mon;
  longint limit_cycles = 200_000;

  // Scenario: segment 0 is the internal-mode frame, segment 1 the external one after the commit
  bit align;
  int t0_offset;
  int fallback = 2600;
  int sync_timeout = 1000;
  int events[2];
  int lengths[2];
  bit [31:0] tx_base[2] = '{32'h0001_0000, 32'h0002_0000};
  bit [31:0] tx_stride[2] = '{32'h100, 32'h200};
  bit [31:0] rx_base[2] = '{32'h0010_0000, 32'h0020_0000};
  bit [31:0] rx_stride[2] = '{32'h1000, 32'h800};
  nbf_pair_event ev[2][8];
  int first_b;
  int inhibit_first;
  int inhibit_count;
  // Cycles from the start of the slot before the inhibited ones to the inhibit edge, when the
  // edge falls inside that slot's event (-1 to abort it before any element drives)
  bit abort_in_flight;
  int abort_offset;
  // Event 0 of the external frame held in memory past FALLBACK_INTERVAL, so its slot is NOT_READY
  bit late_first;
  // Where in the interval before the external frame the commits start, in percent of the room
  int commit_place;
  // CTRL.ABORT written after the last event has ended and before its receive trigger, which
  // must still be sent although the frame has ended
  bit abort_last;
  int abort_after;
  // Otherwise the external frame repeats until a STOP written in its last planned slot
  bit stop_last;
  // An inhibit pulse aborts the event of slot busy_slot - 1 in its last waveform cycles, and
  // the clamp of ABORT_CLAMP 63 runs into slot busy_slot, which is skipped with BUSY
  int busy_slot;
  int busy_element;
  int busy_offset;
  int abort_clamp = 63;
  bit plant;
  int early_syncs;
  nbf_pair_slot slots[$];

  // Error log entries of the transmit block
  bit [15:0] rec_frame[$];
  bit [15:0] rec_index[$];
  bit [7:0] rec_flags[$];
  bit rec_fired[$];
  // Error log entries of the receive block
  bit [15:0] rx_rec_line[$];
  bit [15:0] rx_rec_flags[$];
  bit done;
  int compared;
  nbf_stim stim;

  // Reset of the transmit block alone: after reset_after triggers, rst_ni falls reset_ns after
  // a clock edge, in the cycle of the next trigger (ResetAtTrigger, moved by reset_offset), in a
  // cycle in which an element of the next event drives (ResetInPulse) or anywhere in the slot
  // before that trigger (ResetInSlot), and it stays low for reset_cycles cycles
  localparam int ResetAtTrigger = 0;
  localparam int ResetInPulse = 1;
  localparam int ResetInSlot = 2;
  int reset_kind;
  int reset_after;
  int reset_offset;
  real reset_ns;
  int reset_cycles;
  longint reset_fall = -1;
  longint reset_rise = -1;
  int triggers_before;

  function new(virtual nbf_ctl_if ctl, virtual nbf_ctl_if tx_ctl, virtual nbf_adc_if adc_vif,
               virtual nbf_apb_if rx_apb_vif, virtual nbf_apb_if tx_apb_vif,
               virtual nbf_axi_if rx_axi_vif, virtual nbf_axi_if tx_axi_vif,
               virtual nbf_axis_if axis_vif, virtual nbf_pair_if pair_vif,
               virtual nbf_edge_if tx_edges, string name, int seed, int tx_nch);
    nbf_rng mem_rng = new(longint'(seed) + 1);
    this.ctl = ctl;
    this.tx_ctl = tx_ctl;
    this.pair = pair_vif;
    this.tx_apb_vif = tx_apb_vif;
    this.tx_axi_vif = tx_axi_vif;
    this.tx_edges = tx_edges;
    this.name = name;
    this.seed = seed;
    this.tx_nch = tx_nch;
    rng = new(longint'(seed));
    model = new();
    adc = new(adc_vif, rng.range(0, 1));
    rx_apb = new(rx_apb_vif);
    tx_apb = new(tx_apb_vif);
    rx_mem = new(rx_axi_vif, mem_rng);
    tx_mem = new(tx_axi_vif, mem_rng);
    rx_mem.adc = adc;
    tx_mem.adc = adc;
    mon = new(pair_vif, axis_vif);
  endfunction

  // Plan

  function nbf_table_spec rx_table(int length);
    nbf_table_spec t = new(1, 1'b0, 0, NCH, rng.range(0, 6));
    int step = (length - 1) / (t.segs + 1);
    for (int sb = 0; sb < 2; sb++) begin
      for (int s = 0; s < t.segs; s++) t.bnd[sb][s] = (s + 1) * step - rng.range(0, step / 2);
      for (int i = 0; i < NCH; i++) begin
        t.tau0[sb][i] = rng.range(1000, 6000);
        t.unit[sb][i] = rng.range(1, 4);
        t.dir[sb][i] = rng.range(0, 1) == 1;
        t.weight[sb][i] = rng.range(1, 4095);
        for (int s = 0; s < t.segs; s++) t.code[sb][s][i] = 2'(rng.range(0, 2));
      end
    end
    return t;
  endfunction

  function int pick_other(int lo, int hi, int other);
    int v;
    do v = rng.range(lo, hi); while (v == other);
    return v;
  endfunction

  function void plan();
    int crc_event, axi_event, missing, late, early;

    align = rng.range(0, 1) == 1;
    t0_offset = rng.range(0, 400);
    events[0] = rng.range(5, 7);
    events[1] = rng.range(5, 6);
    // A line and its gap fit in the shortest interval (2,400 cycles, 1,200 sample periods)
    lengths[0] = rng.range(900, 1100);
    lengths[1] = rng.range(800, 1000);
    first_b = events[0] + rng.range(2, events[0] - 1);

    for (int seg = 0; seg < 2; seg++) begin
      for (int k = 0; k < events[seg]; k++) begin
        ev[seg][k] = new();
        ev[seg][k].interval = rng.range(2400, 2800);
        if (align) ev[seg][k].interval &= ~1;
        ev[seg][k].random_wave(rng, tx_nch);
      end
    end

    // Damaged descriptors, in both repeats of the first frame
    crc_event = rng.range(1, events[0] - 1);
    axi_event = pick_other(1, events[0] - 1, crc_event);
    ev[0][crc_event].bad_crc = 1'b1;
    ev[0][axi_event].axi_error = 1'b1;
    if (rng.chance(50)) ev[1][rng.range(0, events[1] - 1)].bad_format = 1'b1;

    // The inhibit is lifted before the commit slot
    inhibit_first = rng.range(2, first_b - 3);
    inhibit_count = rng.range(2, 3);
    if (inhibit_first + inhibit_count > first_b - 1) inhibit_count = first_b - 1 - inhibit_first;

    // On half the seeds the inhibit rises while the event before it is in flight. The event ends
    // in cycle S + FireLatency + D + W - 1 and the abort acts InhibitLatency cycles after the edge.
    if (rng.chance(50) && ev[0][(inhibit_first-1)%events[0]].trusted()) begin
      nbf_pair_event e = ev[0][(inhibit_first-1)%events[0]];
      int last = e.largest_delay(tx_nch) + e.wave_length() - 1;
      abort_in_flight = 1'b1;
      abort_offset = rng.chance(25) ? -1 : rng.range(0, last < 20 ? last : 20);
    end

    // The BUSY pair of slots lies before the commit and away from the inhibit, and the event
    // that is stretched to its interval is trusted. In its other repeats it must not be the
    // event before the inhibit, whose rising edge would abort it there too. A further repeat
    // of the first frame makes room when no slot is left.
    forever begin
      int candidates[$];
      for (int g = 2; g <= first_b - 2; g++) begin
        int stretched = (g - 1) % events[0];
        bit clear = g - 1 > inhibit_first + inhibit_count || g < inhibit_first - 1;
        if (clear && ev[0][stretched].trusted() && stretched != (inhibit_first - 1) % events[0])
          candidates.push_back(g);
      end
      if (candidates.size() > 0) begin
        busy_slot = candidates[rng.range(0, candidates.size() - 1)];
        break;
      end
      first_b += events[0];
    end
    begin
      nbf_pair_event e = ev[0][(busy_slot-1)%events[0]];
      busy_element = e.fill_interval(rng, tx_nch);
      busy_offset = rng.range(0, e.wave_length() - 1);
    end

    late_first = rng.chance(50);
    commit_place = rng.range(0, 100);
    begin
      nbf_pair_event e = ev[1][events[1]-1];
      abort_after = FireLatency + e.largest_delay(tx_nch) + e.wave_length() + 8;
      abort_last = rng.chance(50) && e.trusted();
      if (abort_last && FireLatency + t0_offset < abort_after + 100)
        t0_offset = abort_after + 100 - FireLatency;
      stop_last = !abort_last;
    end
    missing = rng.range(1, events[1] - 2);
    late = pick_other(1, events[1] - 1, missing);
    early = rng.range(0, events[1] - 2);

    for (int g = 0; g < first_b + events[1]; g++) begin
      nbf_pair_slot s = new();
      s.segment = g >= first_b;
      s.frame = s.segment ? 0 : g / events[0];
      s.index = s.segment ? g - first_b : g % events[0];
      s.ev = ev[s.segment][s.index];
      s.interval = s.ev.trusted() ? s.ev.interval : fallback;
      s.length = lengths[s.segment];
      s.flags[TxFlagCrc] = s.ev.bad_crc;
      s.flags[TxFlagAxi] = s.ev.axi_error;
      s.flags[TxFlagFormat] = s.ev.bad_format;
      s.flags[TxFlagInhibited] = g >= inhibit_first && g < inhibit_first + inhibit_count;
      if ((abort_in_flight && g == inhibit_first - 1) || g == busy_slot - 1) begin
        s.flags[TxFlagInhibited] = 1'b1;
        s.flags[TxFlagAborted]   = 1'b1;
      end
      s.flags[TxFlagBusy] = g == busy_slot;
      if (s.segment) begin
        if (s.index == missing) s.sync = SyncMissing;
        else if (s.index == late) s.sync = SyncLate;
        else s.sync = SyncOnTime;
        s.sync_delay = s.sync == SyncLate ? rng.range(400, 900) : rng.range(0, 40);
        s.flags[TxFlagSyncMissing] = s.sync == SyncMissing;
        s.early_sync = s.index == early;
        early_syncs += int'(s.early_sync);
      end
      if (late_first && g == first_b) begin
        s.flags = '0;
        s.flags[TxFlagNotReady] = 1'b1;
        s.interval = fallback;
        s.sync = SyncNone;
      end
      // An event aborted in flight by an inhibit fired, and carries INHIBITED with ABORTED
      s.skipped = s.flags[TxFlagSyncMissing:0] != 0 && !s.flags[TxFlagAborted];
      slots.push_back(s);
    end

    // A planted expectation that the run must fail on: slot 0 skipped
    if (plant) begin
      slots[0].flags[TxFlagInhibited] = 1'b1;
      slots[0].skipped = 1'b1;
    end

    nbf_log::info($sformatf(
                  "%0d slots: %0d events internal, ALIGN %0b, commit at %0d %% of the interval before slot %0d, %0d events external, T0_OFFSET %0d",
                  slots.size(), events[0], align, commit_place, first_b, events[1], t0_offset));
    nbf_log::info($sformatf("BUSY in slot %0d: element %0d of slot %0d clamped in wave cycle %0d",
                            busy_slot, busy_element, busy_slot - 1, busy_offset));
    if (stop_last) nbf_log::info("STOP in the last slot of the external frame");
    if (late_first) nbf_log::info("event 0 of the external frame arrives after its slot");
    if (abort_last)
      nbf_log::info($sformatf("ABORT %0d cycles after the start of the last slot", abort_after));
    if (abort_in_flight)
      nbf_log::info($sformatf("inhibit edge %0d cycles after the start of slot %0d", abort_offset,
                              inhibit_first - 1));
    foreach (slots[g])
    nbf_log::info($sformatf(
                  "slot %0d: frame %0d event %0d interval %0d flags 0x%02h%s",
                  g,
                  slots[g].frame,
                  slots[g].index,
                  slots[g].interval,
                  slots[g].flags,
                  slots[g].segment ? $sformatf(", sync %s +%0d", slots[g].sync.name(),
                                               slots[g].sync_delay) : ""));
  endfunction

  function void load();
    bit [63:0] words[$];
    for (int seg = 0; seg < 2; seg++) begin
      for (int k = 0; k < events[seg]; k++) begin
        bit [31:0] addr = tx_base[seg] + 32'(k) * tx_stride[seg];
        ev[seg][k].encode(model, k, words);
        tx_mem.load(addr, words);
        if (ev[seg][k].axi_error) tx_mem.resp_map[addr+8*7] = Slverr;
        model.encode(rx_table(lengths[seg]), words);
        rx_mem.load(rx_base[seg] + 32'(k) * rx_stride[seg], words);
      end
    end
  endfunction

  // Run

  task reset();
    ctl.rst_n = 1'b1;
    tx_ctl.rst_n = 1'b1;
    #1;
    ctl.rst_n = 1'b0;
    tx_ctl.rst_n = 1'b0;
    fork
      adc.run();
      rx_mem.run();
      tx_mem.run();
      mon.run();
      rx_apb.idle();
      tx_apb.idle();
    join_none
    repeat (5) @(posedge ctl.clk);
    #1;
    ctl.rst_n = 1'b1;
    tx_ctl.rst_n = 1'b1;
    repeat (4) @(ctl.cb);
  endtask

  task rx_frame(int seg);
    rx_apb.write(RegFrameBase, rx_base[seg]);
    rx_apb.write(RegFrameStride, rx_stride[seg]);
    rx_apb.write(RegFrameLines, 32'(events[seg]));
    rx_apb.write(RegFrameMode, (32'(NCH) << 16) | 32'd1);
    rx_apb.write(RegFrameLength, 32'(lengths[seg]));
  endtask

  task tx_frame(int seg);
    tx_apb.write(TxFrameBase, tx_base[seg]);
    tx_apb.write(TxFrameStride, tx_stride[seg]);
    tx_apb.write(TxFrameEvents, 32'(events[seg]));
    tx_apb.write(TxFrameRepeat, seg == 0 || stop_last ? 32'd0 : 32'd1);
  endtask

  task tx_settings();
    tx_apb.write(TxT0Offset, 32'(t0_offset));
    tx_apb.write(TxFallback, 32'(fallback));
    tx_apb.write(TxSyncTimeout, 32'(sync_timeout));
    tx_apb.write(TxRxTrigDefault, 32'd1);
    tx_apb.write(TxAbortClamp, 32'(abort_clamp));
  endtask

  task start_frames();
    bit [31:0] status;
    int polls = 0;
    stim = new(limit_cycles / 2);
    stim.fill_noise(rng, 2000);
    adc.start(stim);
    rx_apb.check(RegId, RxIdValue);
    tx_apb.check(TxId, TxIdValue);

    rx_apb.write(RegStuckRun, 32'd0);
    rx_apb.write(RegWatchdog, 32'd0);
    rx_frame(0);
    rx_apb.write(RegCtrl, 32'h3);
    do begin
      rx_apb.read(RegStatus, status);
      polls++;
    end while (status[1:0] != 2'b11 && polls < 64);
    if (status[1:0] != 2'b11) nbf_log::error("receive block not locked with a frame active");

    tx_settings();
    tx_frame(0);
    tx_apb.write(TxCtrl, 32'h3 | (32'(align) << 5));
  endtask

  // Both blocks take their second frame within one event interval. The receive block's next
  // trigger then takes table 0 of its new frame, and the transmit block starts its new frame at
  // the next slot boundary.
  task commit_both(longint boundary);
    rx_frame(1);
    tx_frame(1);
    rx_apb.write(RegCtrl, 32'h3);
    tx_apb.write(TxCtrl, 32'h13 | (32'(align) << 5));
    if (mon.cycle + 8 > boundary)
      nbf_log::error($sformatf("commit done in cycle %0d, too close to the slot boundary %0d",
                               mon.cycle, boundary));
  endtask

  function longint aligned(longint c);
    return align ? mon.on_sample(c) : c;
  endfunction

  // Follow the slots through their receive triggers, place the inhibit, the commit and the syncs
  // from the slot starts seen, and check every start whose cycle the plan fixes
  task walk();
    for (int g = 0; g < slots.size(); g++) begin
      longint expected = slots[g].start;
      longint deadline = expected >= 0 ? expected + FireLatency + t0_offset + 2 :
          mon.cycle + 4 * longint'(fallback + sync_timeout);
      longint started, due;
      int interval = slots[g].interval;

      while (mon.pulse_at.size() <= g && mon.cycle <= deadline) @(mon.tick);
      if (mon.pulse_at.size() <= g) begin
        nbf_log::error($sformatf("no receive trigger for slot %0d (frame %0d event %0d) by cycle %0d",
                                 g, slots[g].frame, slots[g].index, deadline));
        return;
      end
      started = mon.pulse_at[g] - FireLatency - t0_offset;
      if (expected >= 0 && started != expected)
        nbf_log::error($sformatf(
                       "slot %0d (frame %0d event %0d) began in cycle %0d, expected %0d",
                       g,
                       slots[g].frame,
                       slots[g].index,
                       started,
                       expected
                       ));
      due = started + interval;

      if (g + 1 == inhibit_first && !abort_in_flight) mon.drive(started + interval / 2, 1'b0, 1'b1);
      if (g + 1 == inhibit_first + inhibit_count) mon.drive(started + interval / 2, 1'b0, 1'b0);
      if (g + 1 == busy_slot) begin
        longint abort_at = started + FireLatency + slots[g].ev.delay[busy_element] + busy_offset;
        mon.drive(abort_at - InhibitLatency, 1'b0, 1'b1);
        mon.drive(abort_at, 1'b0, 1'b0);
      end
      if (slots[g].early_sync) mon.sync_edge(started + interval / 3);
      if (g + 1 == slots.size()) begin
        if (stop_last) stop_frame(due);
        break;
      end

      // A not-ready first slot begins at FALLBACK_INTERVAL without a sync or the sample grid, and
      // the sync sent meanwhile is ignored without a count
      if (g + 1 == first_b) begin
        if (late_first)
          tx_mem.hold_index[tx_base[1]] = int'((due + fallback + 300 - adc.base) / 2);
        repeat (int'((due - 150 - mon.cycle) * commit_place / 100)) @(mon.tick);
        commit_both(due);
        mon.sync_edge(due + FirstSync);
        slots[g+1].start = late_first ? due + fallback : aligned(due + FirstSync + SyncLatency);
      end else if (slots[g+1].segment == 0) begin
        slots[g+1].start = aligned(due);
        if (abort_in_flight && g + 2 == inhibit_first)
          mon.drive(slots[g+1].start + abort_offset, 1'b0, 1'b1);
      end else if (slots[g+1].sync == SyncMissing) begin
        slots[g+1].start = aligned(due + sync_timeout);
      end else begin
        mon.sync_edge(due - SyncLatency + slots[g+1].sync_delay);
        slots[g+1].start = aligned(due + slots[g+1].sync_delay);
      end

      if (abort_last && g + 2 == slots.size()) abort_frame(slots[g+1].start);
    end
  endtask

  // The write completes two cycles after it starts when the bus is free
  task abort_frame(longint start);
    longint trigger = start + FireLatency + t0_offset;
    bit [31:0] status;
    while (mon.cycle < start + abort_after - 2) @(mon.tick);
    tx_apb.write(TxCtrl, 32'h9);
    tx_apb.read(TxStatus, status);
    if (status[0]) nbf_log::error("transmit frame still running after ABORT");
    if (mon.pulse_at.size() == slots.size())
      nbf_log::error("last receive trigger sent before the frame ended");
    if (mon.cycle + 4 > trigger)
      nbf_log::error($sformatf("ABORT done in cycle %0d, too close to the trigger in cycle %0d",
                               mon.cycle, trigger));
  endtask

  // STOP in the last slot ends the frame at its boundary, so it still runs after the write
  task stop_frame(longint due);
    bit [31:0] status;
    tx_apb.write(TxCtrl, 32'h15 | (32'(align) << 5));
    tx_apb.read(TxStatus, status);
    if (!status[0]) nbf_log::error("transmit frame ended before the boundary after STOP");
    if (mon.cycle + 4 > due)
      nbf_log::error($sformatf("STOP done in cycle %0d, too close to the boundary %0d", mon.cycle,
                               due));
    while (mon.cycle < due + 4) @(mon.tick);
    tx_apb.read(TxStatus, status);
    if (status[0]) nbf_log::error("transmit frame still running after the boundary after STOP");
  endtask

  task drain_log();
    bit [31:0] status, head, pop;
    tx_apb.read(TxErrLogStatus, status);
    repeat (int'(status[4:0])) begin
      tx_apb.read(TxErrLogHead, head);
      tx_apb.read(TxErrLogPop, pop);
      if (!pop[31]) begin
        nbf_log::error("transmit error log entry counted but POP not valid");
        continue;
      end
      rec_frame.push_back(head[31:16]);
      rec_index.push_back(head[15:0]);
      rec_flags.push_back(pop[7:0]);
      rec_fired.push_back(pop[8]);
    end
  endtask

  task drain_rx_log();
    bit [31:0] status, pop;
    rx_apb.read(RegErrLogStatus, status);
    repeat (int'(status[4:0])) begin
      rx_apb.read(RegErrLogPop, pop);
      if (!pop[31]) begin
        nbf_log::error("receive error log entry counted but POP not valid");
        continue;
      end
      rx_rec_line.push_back(pop[15:0]);
      rx_rec_flags.push_back({2'b00, pop[29:16]});
    end
  endtask

  task poll_log();
    while (!done) begin
      repeat (600) @(mon.tick);
      drain_log();
      drain_rx_log();
    end
  endtask

  task hang_watch();
    while (mon.cycle < limit_cycles) @(mon.tick);
    nbf_log::error($sformatf("test still running after %0d cycles", limit_cycles));
    finish();
  endtask

  task run();
    if (name == "tx_reset") begin
      run_tx_reset();
      return;
    end
    plan();
    load();
    reset();
    fork
      hang_watch();
    join_none
    start_frames();
    fork
      poll_log();
    join_none
    walk();
    settle();
    check();
    finish();
  endtask

  // Wait for the last line's end-of-line beat and long enough to see a stray trigger
  task settle();
    longint last = mon.pulse_at.size() > 0 ? mon.pulse_at[$] : mon.cycle;
    longint settle_at = last + 2 * longint'(lengths[0] + lengths[1] + Lag + 3) + fallback;
    while (mon.cycle < settle_at) @(mon.tick);
    done = 1'b1;
    drain_log();
    drain_rx_log();
  endtask

  // Checks

  // Every receive line against the receive model, from the triggers seen. Each trigger's
  // sample period and phase give its w0, and its slot gives the frame and the table, so that
  // every end-of-line word must match the model's exactly and every clean line, also one
  // with TX_SKIPPED, must be bit-exact.
  function void check_lines(int count);
    nbf_line lines[$];
    nbf_scoreboard sb = new();
    int exact = 0;
    for (int i = 0; i < count; i++) begin
      nbf_line ln = new();
      int seg = slots[i].segment;
      longint offset = mon.pulse_at[i] - adc.base;
      ln.line_no = i;
      ln.w0 = int'(offset >>> 1);
      ln.trig_phase = offset[0];
      ln.tx_skipped = mon.pulse_skip[i];
      ln.beams_log2 = 1;
      ln.first = 0;
      ln.width = NCH;
      ln.length = lengths[seg];
      ln.table_index = slots[i].index;
      ln.table_addr = rx_base[seg] + rx_stride[seg] * 32'(slots[i].index);
      lines.push_back(ln);
    end
    model.ingest(stim, 0, 0);
    model.sequence_lines(lines);
    foreach (lines[j]) begin
      nbf_decoded d = new();
      bit [63:0] words[$];
      bit [1:0] resp[$];
      bit [63:0] header = rx_mem.peek(lines[j].table_addr);
      int words_in_table = int'(header[55:43]);
      rx_mem.fetch(lines[j].table_addr, words_in_table < 1 ? 1 : words_in_table, words, resp);
      model.decode(words, resp, lines[j], d);
      model.evaluate(lines[j], d);
    end
    model.share_retired_flags(lines);
    model.share_empty_skips(lines);

    sb.load(lines);
    foreach (mon.beat_data[k]) sb.put(mon.beat_data[k], mon.beat_user[k], mon.beat_last[k]);
    sb.final_check();
    foreach (lines[j]) begin
      nbf_line ln = lines[j];
      bit [63:0] mask = ~(64'(ln.dont_care) << 32);
      if (!ln.check_data)
        nbf_log::error($sformatf("line %0d: the plan meant it clean, the model gives flags 0x%04h",
                                 j, ln.exp_flags));
      if (j >= mon.eol_word.size()) continue;
      if ((mon.eol_word[j] & mask) != (model.eol_word(ln) & mask))
        nbf_log::error($sformatf("line %0d: end-of-line word 0x%016h, model 0x%016h", j,
                                 mon.eol_word[j], model.eol_word(ln)));
      else compared++;
      if (ln.check_data && ln.eol_seen && ln.mismatches == 0 && ln.beats_seen == ln.len_eff)
        exact++;
    end
    if (exact == 0) nbf_log::error("no receive line compared bit-exact");
    nbf_log::info($sformatf("PAIR %0d receive lines bit-exact against the model, %0d data beats",
                            exact, sb.compared));
  endfunction

  task check_counter(nbf_apb_driver apb, bit [11:0] addr, int expected, string what);
    bit [31:0] value;
    apb.read(addr, value);
    if (value != 32'(expected))
      nbf_log::error($sformatf("%s reads %0d, expected %0d", what, value, expected));
    else compared++;
  endtask

  task check();
    int pulses = mon.pulse_at.size();
    int lines = mon.eol_word.size();
    int flagged[$];
    int skipped_lines[$];
    int counts[TxCounters];
    bit [31:0] value;

    // Receive triggers against the plan
    if (pulses != slots.size())
      nbf_log::error($sformatf("%0d receive triggers, the plan has %0d slots", pulses, slots.size()));
    for (int i = 0; i < pulses && i < slots.size(); i++) begin
      if (mon.pulse_skip[i] != slots[i].skipped)
        nbf_log::error($sformatf(
                       "trigger %0d (frame %0d event %0d): rx_skip_o %0b, expected %0b (flags 0x%02h)",
                       i,
                       slots[i].frame,
                       slots[i].index,
                       mon.pulse_skip[i],
                       slots[i].skipped,
                       slots[i].flags
                       ));
      else compared++;
    end

    // The array drives in the slots that fired and stays off in the skipped ones. An event
    // aborted in flight may have driven before the abort or not at all.
    for (int i = 0; i < pulses && i < slots.size(); i++) begin
      longint first = mon.pulse_at[i] - FireLatency - t0_offset;
      longint last = i + 1 < pulses ? mon.pulse_at[i+1] - FireLatency - t0_offset :
          first + slots[i].interval;
      int driven = 0;
      foreach (mon.drive_at[k]) if (mon.drive_at[k] >= first && mon.drive_at[k] < last) driven++;
      if (slots[i].flags[TxFlagAborted]) continue;
      if (slots[i].skipped ? driven != 0 : driven == 0)
        nbf_log::error($sformatf(
                       "slot %0d (frame %0d event %0d): %0d cycles with an element driven, %s",
                       i,
                       slots[i].frame,
                       slots[i].index,
                       driven,
                       slots[i].skipped ? "skipped" : "fired"
                       ));
      else compared++;
    end

    // One line per trigger, in order, TX_SKIPPED exactly on the skipped ones, and every line
    // as the receive model has it
    if (lines != pulses)
      nbf_log::error($sformatf("%0d end-of-line beats for %0d receive triggers", lines, pulses));
    check_lines(pulses < slots.size() ? pulses : slots.size());
    for (int i = 0; i < lines; i++) begin
      bit [63:0] w = mon.eol_word[i];
      bit skip = i < pulses ? mon.pulse_skip[i] : 1'b0;
      bit [15:0] expected = skip ? 16'(1 << LineFlagTxSkipped) : 16'd0;
      int length = i < slots.size() ? slots[i].length : 0;
      if (w[15:0] != 16'(i))
        nbf_log::error($sformatf("end-of-line beat %0d carries line number %0d", i, w[15:0]));
      if (w[47:32] != expected)
        nbf_log::error($sformatf(
                       "line %0d: flags 0x%04h, expected 0x%04h (trigger with rx_skip_o %0b)",
                       i,
                       w[47:32],
                       expected,
                       skip
                       ));
      if (int'(w[30:16]) != length || mon.eol_data[i] != length)
        nbf_log::error($sformatf(
                       "line %0d: %0d beats delivered and %0d seen, expected %0d",
                       i,
                       w[30:16],
                       mon.eol_data[i],
                       length
                       ));
      compared++;
    end

    // Error log entries in slot order, each skipped one on the line of the same index
    foreach (slots[g]) if (slots[g].flags != 0) flagged.push_back(g);
    if (rec_frame.size() != flagged.size())
      nbf_log::error($sformatf("%0d transmit error log entries, the plan has %0d flagged slots",
                               rec_frame.size(), flagged.size()));
    for (int k = 0; k < rec_frame.size() && k < flagged.size(); k++) begin
      nbf_pair_slot s = slots[flagged[k]];
      int g = flagged[k];
      if (rec_frame[k] != 16'(s.frame) || rec_index[k] != 16'(s.index) || rec_flags[k] != s.flags ||
          rec_fired[k] != !s.skipped) begin
        nbf_log::error($sformatf(
                       "error log entry %0d: frame %0d event %0d flags 0x%02h fired %0b, expected slot %0d: frame %0d event %0d flags 0x%02h fired %0b",
                       k,
                       rec_frame[k],
                       rec_index[k],
                       rec_flags[k],
                       rec_fired[k],
                       g,
                       s.frame,
                       s.index,
                       s.flags,
                       !s.skipped
                       ));
        continue;
      end
      if (!rec_fired[k] && (g >= lines || !mon.eol_word[g][32+LineFlagTxSkipped]))
        nbf_log::error($sformatf("skipped slot %0d (frame %0d event %0d) has no line with TX_SKIPPED",
                                 g, s.frame, s.index));
      compared++;
    end

    // Counters of both blocks
    foreach (slots[g]) begin
      if (slots[g].skipped) counts[1]++;
      else counts[0]++;
      for (int f = 0; f < 8; f++) if (slots[g].flags[f]) counts[2+f]++;
    end
    counts[TxCntSyncEarly] = early_syncs;
    for (int k = 0; k < TxCounters; k++)
    check_counter(tx_apb, TxCntBase + 12'(4 * k), counts[k], $sformatf("transmit counter %0d", k));
    check_counter(tx_apb, TxErrLogStatus, 0, "transmit ERRLOG_STATUS");
    check_counter(rx_apb, RegCntBase, slots.size(), "receive CNT_LINES");
    check_counter(rx_apb, RegCntBase + 12'h4, counts[1], "receive CNT_DAMAGED");
    check_counter(rx_apb, RegCntBase + 12'(8 + 4 * LineFlagTxSkipped), counts[1],
                  "receive CNT_TX_SKIPPED");
    check_counter(rx_apb, RegErrLogStatus, 0, "receive ERRLOG_STATUS");

    // The receive error log holds the skipped lines, in order
    skipped_lines = {};
    foreach (slots[g]) if (slots[g].skipped) skipped_lines.push_back(g);
    if (rx_rec_line.size() != skipped_lines.size())
      nbf_log::error($sformatf("%0d receive error log entries, the plan skips %0d slots",
                               rx_rec_line.size(), skipped_lines.size()));
    for (int k = 0; k < rx_rec_line.size() && k < skipped_lines.size(); k++) begin
      if (rx_rec_line[k] != 16'(skipped_lines[k]) || rx_rec_flags[k] != 16'(1 << LineFlagTxSkipped))
        nbf_log::error($sformatf(
                       "receive error log entry %0d: line %0d flags 0x%04h, expected line %0d with TX_SKIPPED",
                       k,
                       rx_rec_line[k],
                       rx_rec_flags[k],
                       skipped_lines[k]
                       ));
      else compared++;
    end
    tx_apb.read(TxStatus, value);
    if (value[0]) nbf_log::error("transmit frame still running at the end");
    tx_apb.read(TxIrqStatus, value);
    if (!value[0]) nbf_log::error("transmit FRAME_DONE not set at the end");
    rx_apb.read(RegStatus, value);
    if (value[2]) nbf_log::error("receive block still busy at the end");

    if (lines == 0 || flagged.size() == 0 || rec_frame.size() == 0 || compared == 0)
      nbf_log::error("nothing compared");
    nbf_log::info($sformatf(
                  "PAIR %0d triggers, %0d skipped, %0d lines, %0d error log entries, %0d checks",
                  pulses,
                  counts[1],
                  lines,
                  rec_frame.size(),
                  compared
                  ));
  endtask

  // Reset of the transmit block alone

  function void plan_tx_reset();
    string kinds[3] = '{"at a trigger", "in a pulse", "in a slot"};
    t0_offset = rng.range(0, 400);
    events[0] = rng.range(4, 6);
    lengths[0] = rng.range(900, 1100);
    for (int k = 0; k < events[0]; k++) begin
      ev[0][k] = new();
      ev[0][k].interval = rng.range(2400, 2800);
      ev[0][k].random_wave(rng, tx_nch);
    end
    reset_after = rng.range(2, events[0] + 1);
    reset_kind = rng.range(ResetAtTrigger, ResetInSlot);
    reset_offset = reset_kind == ResetAtTrigger ? rng.range(-2, 1) : 0;
    // Away from both clock edges and from the APB drives 1 ns after an edge. A fall in a pulse
    // comes after the check of the pulsers in the middle of its cycle.
    if (reset_kind != ResetInPulse && rng.chance(50)) reset_ns = 1.5 + 0.25 * real'(rng.range(0, 12));
    else reset_ns = 6.0 + 0.25 * real'(rng.range(0, 14));
    reset_cycles = rng.range(4, 20);
    nbf_log::info($sformatf(
                  "%0d events, T0_OFFSET %0d, transmit rst_ni falls %s after %0d triggers (offset %0d), %0.2f ns after the edge, for %0d cycles",
                  events[0],
                  t0_offset,
                  kinds[reset_kind],
                  reset_after,
                  reset_offset,
                  reset_ns,
                  reset_cycles
                  ));
  endfunction

  // Transmit outputs in the middle of every cycle from the fall of rst_ni to the first cycle out
  // of reset. The block runs on until the third edge after the fall, its outputs are low from
  // there to the third edge after the rise, and the pulsers are low from the fall itself.
  task watch_tx_reset();
    forever begin
      longint c;
      longint k;
      bit in_reset;
      @(negedge ctl.clk);
      c = mon.cycle;
      k = c - reset_fall;
      in_reset = k >= 3 && (reset_rise < 0 || c < reset_rise + 3);
      if ((pair.drive !== 1'b0 || pair.clamp !== 1'b0) && (tx_ctl.rst_n !== 1'b1 || in_reset))
        nbf_log::error($sformatf("pair: pulser output high in cycle %0d of the transmit reset", k));
      if (in_reset) begin
        if (tx_ctl.block_rst_n !== 1'b0)
          nbf_log::error($sformatf("pair: reset model not in reset in cycle %0d", k));
        if (pair.rx_trig !== 1'b0 || pair.rx_skip !== 1'b0 || tx_apb_vif.pready !== 1'b0 ||
            tx_apb_vif.irq !== 1'b0 || tx_axi_vif.arvalid !== 1'b0 || tx_axi_vif.rready !== 1'b0)
          nbf_log::error($sformatf(
                         "pair: transmit output high in cycle %0d of its reset: trig %b skip %b pready %b irq %b arvalid %b rready %b",
                         k,
                         pair.rx_trig,
                         pair.rx_skip,
                         tx_apb_vif.pready,
                         tx_apb_vif.irq,
                         tx_axi_vif.arvalid,
                         tx_axi_vif.rready
                         ));
        else compared++;
      end else if (tx_apb_vif.pready !== 1'b1 || tx_axi_vif.rready !== 1'b1 ||
                   tx_ctl.block_rst_n !== 1'b1) begin
        string when = k < 3 ? "after the fall of rst_ni" : "out of reset";
        nbf_log::error($sformatf(
                       "pair: transmit block not running in cycle %0d %s: pready %b rready %b",
                       k,
                       when,
                       tx_apb_vif.pready,
                       tx_axi_vif.rready
                       ));
      end else begin
        compared++;
      end
      if (reset_rise >= 0 && c >= reset_rise + 3) break;
    end
  endtask

  task reset_transmit();
    longint due;
    longint target;
    int n = reset_after;
    int interval;
    bit driving;
    while (mon.pulse_at.size() < n && mon.cycle < limit_cycles) @(mon.tick);
    interval = ev[0][(n-1)%events[0]].interval;
    due = mon.pulse_at[n-1] + interval;
    case (reset_kind)
      ResetAtTrigger: target = due + reset_offset;
      ResetInPulse: target = due - t0_offset;
      default: target = due - rng.range(200, interval - 200);
    endcase
    while (mon.cycle < target) @(mon.tick);

    // A fall in a pulse waits for a cycle in which an element drives
    if (reset_kind == ResetInPulse) begin
      driving = 1'b0;
      while (!driving && mon.cycle < target + 400) begin
        #5.5;
        driving = pair.drive === 1'b1 || pair.clamp === 1'b1;
        if (!driving) @(mon.tick);
      end
      if (!driving) nbf_log::error("pair: no element drove in the event chosen for the reset");
      #(reset_ns - 5.5);
    end else begin
      #(reset_ns);
    end
    reset_fall = mon.cycle;
    triggers_before = mon.pulse_at.size();
    if (reset_kind == ResetAtTrigger && reset_offset == 0 && pair.rx_trig !== 1'b1)
      nbf_log::error($sformatf("pair: no trigger in cycle %0d of the reset", reset_fall));
    tx_ctl.rst_n = 1'b0;
    nbf_log::info($sformatf("transmit rst_ni falls in cycle %0d, trigger %b, pulsers %b", reset_fall,
                            pair.rx_trig, pair.drive || pair.clamp));
    fork
      watch_tx_reset();
    join_none
    #0.001;
    if (pair.drive !== 1'b0 || pair.clamp !== 1'b0)
      nbf_log::error("pair: pulser output still high after the fall of transmit rst_ni");

    repeat (reset_cycles) @(mon.tick);
    #(reset_ns);
    reset_rise = mon.cycle;
    tx_ctl.rst_n = 1'b1;
    while (mon.cycle < reset_rise + 4) @(mon.tick);
  endtask

  // The transmit block plays its frame once more after the receive line in flight has ended
  task restart_transmit(output int first);
    longint quiet = mon.pulse_at.size() > 0 ? mon.pulse_at[$] : mon.cycle;
    quiet += 2 * longint'(lengths[0] + Lag + Gap) + 100;
    while (mon.cycle < quiet) @(mon.tick);
    first = mon.pulse_at.size();
    tx_settings();
    tx_apb.write(TxFrameBase, tx_base[0]);
    tx_apb.write(TxFrameStride, tx_stride[0]);
    tx_apb.write(TxFrameEvents, 32'(events[0]));
    tx_apb.write(TxFrameRepeat, 32'd1);
    tx_apb.write(TxCtrl, 32'h3);
  endtask

  task run_tx_reset();
    int first;
    longint deadline;
    plan_tx_reset();
    load();
    reset();
    fork
      hang_watch();
    join_none
    start_frames();
    fork
      poll_log();
    join_none
    reset_transmit();
    restart_transmit(first);
    deadline = mon.cycle + longint'(events[0] + 2) * 2800 + 2000;
    while (mon.pulse_at.size() < first + events[0] && mon.cycle < deadline) @(mon.tick);
    settle();
    check_tx_reset(first);
    finish();
  endtask

  task check_tx_reset(int first);
    int pulses = mon.pulse_at.size();
    int lines = mon.eol_word.size();
    bit [31:0] value;

    // Triggers: every one clean, none while the transmit block is in reset, and the frame played
    // once after the restart
    if (triggers_before < reset_after)
      nbf_log::error($sformatf("%0d triggers before the reset, planned %0d", triggers_before,
                               reset_after));
    if (pulses != first + events[0])
      nbf_log::error($sformatf("%0d triggers after the restart, expected %0d", pulses - first,
                               events[0]));
    foreach (mon.pulse_at[i]) begin
      if (mon.pulse_skip[i])
        nbf_log::error($sformatf("trigger %0d in cycle %0d with rx_skip_o", i, mon.pulse_at[i]));
      if (mon.pulse_at[i] >= reset_fall + 3 && mon.pulse_at[i] < reset_rise + 3)
        nbf_log::error($sformatf("trigger %0d in cycle %0d, while the transmit block is in reset",
                                 i, mon.pulse_at[i]));
    end

    // One clean line per trigger, in order, each against the receive model. Line i takes table
    // i mod the frame's line count.
    slots.delete();
    for (int i = 0; i < pulses; i++) begin
      nbf_pair_slot s = new();
      s.segment = 0;
      s.index = i % events[0];
      s.ev = ev[0][s.index];
      s.length = lengths[0];
      slots.push_back(s);
    end
    if (lines != pulses)
      nbf_log::error($sformatf("%0d end-of-line beats for %0d receive triggers", lines, pulses));
    check_lines(pulses);
    for (int i = 0; i < lines; i++) begin
      bit [63:0] w = mon.eol_word[i];
      if (w[15:0] != 16'(i) || w[47:32] != 16'd0 || int'(w[30:16]) != lengths[0] ||
          mon.eol_data[i] != lengths[0])
        nbf_log::error($sformatf(
                       "line %0d: end-of-line word 0x%016h with %0d data beats seen, expected line %0d, no flag, %0d beats",
                       i,
                       w,
                       mon.eol_data[i],
                       i,
                       lengths[0]
                       ));
      else compared++;
    end

    // Counters and logs of both blocks. The transmit counters restarted with its reset.
    if (rec_frame.size() != 0 || rx_rec_line.size() != 0)
      nbf_log::error($sformatf("%0d transmit and %0d receive error log entries", rec_frame.size(),
                               rx_rec_line.size()));
    check_counter(tx_apb, TxCntBase, events[0], "transmit CNT_FIRED");
    check_counter(tx_apb, TxCntBase + 12'h4, 0, "transmit CNT_SKIPPED");
    check_counter(rx_apb, RegCntBase, pulses, "receive CNT_LINES");
    check_counter(rx_apb, RegCntBase + 12'h4, 0, "receive CNT_DAMAGED");
    tx_apb.read(TxStatus, value);
    if (value[0]) nbf_log::error("transmit frame still running at the end");
    tx_apb.read(TxIrqStatus, value);
    if (!value[0]) nbf_log::error("transmit FRAME_DONE not set at the end");
    rx_apb.read(RegStatus, value);
    if (value[2]) nbf_log::error("receive block still busy at the end");
    if (tx_edges.changes == 0) nbf_log::error("no transmit output change seen by the edge check");
    nbf_log::info($sformatf(
                  "PAIR %0d triggers (%0d before the reset), %0d lines, %0d transmit output changes, %0d between edges, %0d checks",
                  pulses,
                  triggers_before,
                  lines,
                  tx_edges.changes,
                  tx_edges.off_edge,
                  compared
                  ));
  endtask

  task finish();
    if (nbf_log::errors == 0) begin
      $display("TEST PASSED %s seed %0d", name, seed);
      $finish;
    end else begin
      $display("TEST FAILED %s seed %0d errors %0d", name, seed, nbf_log::errors);
      $fatal(1, "test failed");
    end
  endtask
endclass
