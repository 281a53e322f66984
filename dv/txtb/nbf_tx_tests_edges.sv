// Counters, CTRL while an external slot waits, registers at frame ends, the cycle
// of every register change, random syncs
class nbf_tx_tests_edges extends nbf_tx_tests_apb;
  bit driving;
  int frame_end_checks;
  int probes[string];

  function new(nbf_tx_env env);
    super.new(env);
  endfunction

  virtual task run_more(string name, output bit found);
    found = 1'b1;
    case (name)
      "counter_saturation": counter_saturation();
      "ext_waiting_ctrl": ext_waiting_ctrl();
      "frame_end_regs": frame_end_regs();
      "regs_timing": regs_timing();
      "external_random": external_random();
      default: super.run_more(name, found);
    endcase
  endtask

  // Sync pulses that would start in the past are never driven
  function void sync_at(longint at, int width = 2);
    if (at > env.now()) env.pins.sync_pulse(at, width);
  endfunction

  // STATUS, IRQ_STATUS and the record registers read from 4 cycles after a frame end or
  // a switch to a committed frame in cycle e, when they all show it
  task end_reads(longint e);
    bit [31:0] v;
    env.apb.read(TxRegStatus, v, e + 5);
    env.apb.read(TxRegIrqStatus, v, e + 8);
    env.apb.read(TxRegLastStatus, v, e + 11);
    env.apb.read(TxRegLastEvent, v, e + 14);
    env.apb.read(TxRegErrLogStatus, v, e + 17);
    env.apb.read(TxRegCntBase + 4 * CntSkipped, v, e + 20);
    frame_end_checks++;
  endtask

  task frame_end_reads(int n);
    while (env.model.frame_ends.size() <= n) @(env.mon.stepped);
    end_reads(env.model.frame_ends[n]);
  endtask

  task frame_switch_reads(int n);
    longint at;
    env.wait_frame_start(n, at);
    end_reads(at);
  endtask

  // Counters

  // Eight events in which every counter steps at least once per round: a good event
  // with an early sync in its slot, CRC, AXI and FORMAT failures, an event aborted by
  // an inhibit whose clamp makes the next slot BUSY, a missing sync and a descriptor
  // held past its slot
  function nbf_tx_frame counting_frame();
    nbf_tx_frame f = new_frame(8, 0);
    f.external = 1'b1;
    f.sync_timeout = 60;
    f.fallback = 300;
    f.abort_clamp = 63;
    for (int k = 0; k < 8; k++) begin
      nbf_tx_desc d;
      if (k == 4) begin
        d = new();
        d.index = 16'(k);
        d.steps = 3;
        d.level[0] = 2'd1;
        d.hold[0] = 6'd12;
        d.level[1] = 2'd0;
        d.hold[1] = 6'd12;
        d.level[2] = 2'd2;
        d.hold[2] = 6'd12;
        d.random_elements(rng, 200);
        d.enable[1] = 1'b1;
        d.delay[1] = 13'd200;
        d.interval = 256;
      end else begin
        d = good_desc(f, k, 0, 8, 100, 40);
      end
      f.descs.push_back(d);
    end
    f.descs[1].crc_xor = 32'h4;
    f.descs[3].tag = 16'h5855;
    env.mem.resp[f.addr(2)+8*5] = 2'b10;
    return f;
  endfunction

  task drive_counting(nbf_tx_frame f);
    int seen;
    while (!(env.model.entries.exists(0) && env.model.entries[0].arrived)) env.wait_cycles(1);
    sync_at(env.model.entries[0].rlast_at + 4);
    seen = env.model.slots.size();
    while (driving) begin
      nbf_tx_rec_t s;
      while (env.model.slots.size() == seen && driving) @(env.mon.stepped);
      if (!driving) break;
      seen = env.model.slots.size();
      s = env.model.slots[$];
      case (s.event_no)
        0: sync_at(s.start + 100);
        4: begin
          env.pins.inhibit_pulse(s.start + 200, 2);
          env.mem.hold[f.addr(7)+8*21] = s.start + 256 + longint'(f.descs[5].interval) +
              longint'(f.sync_timeout) + longint'(f.descs[6].interval) + 10;
        end
        default: ;
      endcase
      if (s.event_no != 5) sync_at(env.model.due - 3);
    end
  endtask

  // 20 cycles into a slot no counter steps for a while
  task quiet_point();
    env.wait_slots(env.model.slots.size() + 1);
    env.wait_until(env.model.slot_start + 20);
  endtask

  // At a point where no counter steps, every counter reads exactly the model's value,
  // which has grown by at least one per round of the counting frame, and COUNTER_SAT
  // has not been raised
  task check_counts(int at_least);
    bit [31:0] v;
    bit [31:0] irq;
    quiet_point();
    for (int i = 0; i < TxNumCounters; i++) begin
      bit [31:0] expected = env.model.regs.counters[i];
      env.apb.read(12'(TxRegCntBase + 4 * i), v);
      env.expect_that(v == expected && expected >= 32'(at_least),
                      $sformatf("counter %0d reads %0d, model %0d, at least %0d", i, v, expected,
                                at_least));
    end
    env.apb.read(TxRegIrqStatus, irq);
    env.expect_that(!irq[IrqCounterSat], "no COUNTER_SAT below the top");
    $display("COUNTS at least %0d: %p", at_least, env.model.regs.counters);
  endtask

  // A counter clear placed around a record that steps CNT_SKIPPED. Only a count in the
  // clear's own cycle or later survives it, and neither order raises COUNTER_SAT.
  task clear_near_record(int d);
    bit [31:0] v;
    bit [31:0] irq;
    longint x;
    bit kept;
    bit won;
    do begin
      env.wait_slots(env.model.slots.size() + 1);
    end while (!(env.model.slots[$].event_no inside {1, 2, 3, 7}));
    env.wait_until(env.model.slot_start + 20);
    x = env.model.due;
    env.apb.write(TxRegCounterClear, 32'h1, 4'hF, x + d);
    env.wait_until(x + 10);
    env.apb.read(TxRegCntBase + 4 * CntSkipped, v);
    env.apb.read(TxRegIrqStatus, irq);
    kept = v == 1 && !irq[IrqCounterSat];
    won = v == 0 && !irq[IrqCounterSat];
    same_cycle_verdict("counter clear", d, kept, won);

    // A clear away from any record before the next trial
    env.wait_until(x + 60);
    env.apb.write(TxRegCounterClear, 32'h1);
    env.apb.write(TxRegIrqStatus, 32'hFF);
    env.wait_cycles(8);
  endtask

  // Saturation itself is left to the tx_counters proof, because no test of sensible
  // length brings a counter near 0xFFFFFFFF
  task counter_saturation();
    nbf_tx_frame f = counting_frame();
    int offsets[5] = '{-1, 0, 1, 2, 4};
    env.apb.write(TxRegIrqEnable, 32'h80);
    env.run_frame(f);
    driving = 1'b1;
    fork
      drive_counting(f);
    join_none
    env.wait_slots(9);
    check_counts(1);
    env.wait_slots(env.model.slots.size() + 16);
    check_counts(3);
    foreach (offsets[j]) clear_near_record(offsets[j]);
    env.wait_slots(env.model.slots.size() + 16);
    check_counts(2);
    driving = 1'b0;
    env.stop();
    env.mem.hold.delete();
    finish_frame();
    env.read_counters();
  endtask

  // CTRL while an external slot waits

  // Sync for the first slot a few cycles after its descriptor arrives
  task first_sync();
    while (!(env.model.entries.exists(0) && env.model.entries[0].arrived)) env.wait_cycles(1);
    sync_at(env.model.entries[0].rlast_at + 6);
  endtask

  // The third slot of an external frame is due at due. The action (1 COMMIT, 2 STOP)
  // acts in due + o and a sync edge allows due + o + sy (none when sy is -100).
  task waiting_trial(int action, int o, int sy);
    int timeout = 40;
    nbf_tx_frame f = new_frame(3, 0);
    nbf_tx_frame g;
    longint due;
    longint act;
    longint allowed;
    longint begin_at;
    bit begun;
    int first = env.model.slots.size();
    int frames_before = env.model.frame_starts.size();
    int ends_before = env.model.frame_ends.size();
    int slots_run = 0;
    string what = $sformatf("%s acting at due %0s%0d, sync %s", action == 1 ? "COMMIT" : "STOP",
                            o < 0 ? "-" : "+", o < 0 ? -o : o,
                            sy == -100 ? "none" : $sformatf("allowing act %0d", sy));
    fill_good(f, 60);
    foreach (f.descs[k]) f.descs[k].rx_trig = 1'b1;
    f.external = 1'b1;
    f.sync_timeout = timeout;
    f.fallback = 300;
    env.apb.write(TxRegIrqStatus, 32'hFF);
    env.run_frame(f);
    first_sync();
    env.wait_slots(first + 1);
    sync_at(env.model.due - 3);
    env.wait_slots(first + 2);
    due = env.model.due;
    act = due + o;
    allowed = sy == -100 ? -1 : act + sy;
    if (allowed >= 0) sync_at(allowed - 3);
    begin_at = allowed >= due && allowed < due + timeout ? allowed : due + timeout;
    begun = act >= begin_at;

    // The new frame's first descriptor is held, so its first slot is a NOT_READY
    // slot at F + 256 whose trigger shows the cycle F
    if (action == 1) begin
      g = new_frame(1, 1);
      fill_good(g, 60);
      g.fallback = 256;
      g.rx_trig_default = 1'b1;
      env.place(g);
      env.mem.hold[g.addr(0)+8*21] = due + 1200;
      env.write_settings(g);
      env.commit(g, act - 1);
      frame_switch_reads(frames_before + 1);
    end else begin
      env.stop(act - 1);
      frame_end_reads(ends_before);
    end
    env.wait_quiet();

    for (int j = first; j < env.model.records.size(); j++) begin
      if (env.model.frame_starts.size() == frames_before + 1 ||
          env.model.records[j].start < env.model.frame_starts[frames_before+1])
        slots_run++;
    end
    if (action == 1) begin
      env.expect_that(env.model.frame_starts.size() == frames_before + 2, {what, ": new frame"});
      if (env.model.frame_starts.size() == frames_before + 2) begin
        longint next = env.model.frame_starts[frames_before+1];
        env.expect_that(begun ? next > begin_at : next == begin_at,
                        {what, ": new frame where the next slot would begin"});
      end
    end else begin
      env.expect_that(env.model.frame_ends[ends_before] == (begun ? env.model.due : act < due ? due : act),
                      {what, ": frame end"});
    end
    env.expect_that(slots_run == (begun ? 3 : 2), {what, ": slots of the first frame"});
    if (begun && begin_at == due + timeout)
      env.expect_that(env.model.records[first+2].flags[6], {what, ": SYNC_MISSING slot"});
    $display("WAITING %s: %0d slots, %s %0d cycles after due", what, slots_run,
             action == 1 ? "new frame" : "frame end", action == 1 ?
             env.model.frame_starts[frames_before+1] - due : env.model.frame_ends[ends_before] - due);
    env.mem.hold.delete();
  endtask

  task ext_waiting_ctrl();
    int offsets[5] = '{-1, 0, 1, 39, 40};
    int syncs[4] = '{-100, -1, 0, 1};
    env.apb.write(TxRegIrqEnable, 32'h01);
    for (int action = 1; action <= 2; action++) begin
      foreach (offsets[j]) begin
        foreach (syncs[s]) waiting_trial(action, offsets[j], syncs[s]);
      end
    end
    finish_frame();
    env.expect_that(frame_end_checks == 40, "every trial checked at its frame end");
  endtask

  // Registers at frame ends

  task frame_end_regs();
    bit [31:0] v;
    env.apb.write(TxRegIrqEnable, 32'h01);
    for (int way = 0; way < 7; way++) begin
      nbf_tx_frame f;
      nbf_tx_frame g;
      int n = env.model.frame_ends.size();
      int first = env.model.slots.size();
      env.apb.write(TxRegIrqStatus, 32'hFF);
      case (way)
        // Last repeat, with CURRENT read in the final slot
        0: begin
          f = new_frame(2, 2);
          fill_good(f, 60);
          env.run_frame(f);
          env.wait_slots(first + 4);
          env.apb.read(TxRegCurrent, v, env.model.slot_start + 8);
          env.apb.read(TxRegStatus, v);
        end
        // Last repeat of an external frame whose syncs time out
        1: begin
          f = new_frame(2, 1);
          fill_good(f, 60);
          f.external = 1'b1;
          f.sync_timeout = 50;
          env.run_frame(f);
          env.wait_slots(first + 2);
          env.apb.read(TxRegCurrent, v, env.model.slot_start + 8);
        end
        // STOP mid-slot
        2: begin
          f = new_frame(3, 0);
          fill_good(f, 60);
          env.run_frame(f);
          env.wait_slots(first + 2);
          env.wait_cycles(30);
          env.stop();
        end
        // ABORT with an event in flight
        3: begin
          f = new_frame(3, 0);
          fill_good(f, 60);
          foreach (f.descs[k]) f.descs[k].enable[0] = 1'b1;
          env.run_frame(f);
          env.wait_slots(first + 2);
          env.wait_cycles(4);
          env.abort_frame();
        end
        // STOP before the first slot
        4: begin
          f = new_frame(2, 1);
          fill_good(f);
          f.fallback = 500;
          env.mem.latency = 200;
          env.run_frame(f);
          env.wait_cycles(60);
          env.stop();
        end
        // ABORT in the final slot of the last repeat
        5: begin
          f = new_frame(1, 1);
          fill_good(f, 60);
          env.run_frame(f);
          env.wait_slots(first + 1);
          env.wait_cycles(40);
          env.abort_frame();
        end
        // A commit that follows at once raises no FRAME_DONE, the committed frame's own end does
        default: begin
          f = new_frame(2, 0);
          g = new_frame(2, 1);
          fill_good(f, 60);
          fill_good(g, 60);
          env.place(g);
          env.run_frame(f);
          env.wait_slots(first + 2);
          env.write_settings(g);
          env.commit(g);
          frame_switch_reads(env.model.frame_starts.size());
        end
      endcase
      frame_end_reads(n);
      env.wait_quiet();
      env.mem.latency = 64;
      env.read_all();
    end
    finish_frame();
    env.expect_that(frame_end_checks == 8, "every frame end checked");
    env.expect_that(env.model.frame_ends.size() == 7 && env.model.frame_starts.size() == 8,
                    "seven frame ends and a switch to a committed frame");
  endtask

  // Register timing

  // A read whose setup phase is in the cycle before a change (o = 0) or in the first cycle
  // of it (o = 1). The scoreboard compares the value, and the model must show the change in
  // exactly that cycle, so that a probe never lands beside the change it is meant for.
  task probe(string what, bit [11:0] addr, longint change, int o);
    bit [31:0] v;
    nbf_tx_view_t old_view;
    nbf_tx_view_t new_view;
    env.apb.read(addr, v, change + o);
    env.wait_until(change + 1);
    if (!env.model.regs.view_at(change - 1, old_view) ||
        !env.model.regs.view_at(change, new_view) ||
        nbf_tx_regs_model::from_view(old_view, addr) ==
        nbf_tx_regs_model::from_view(new_view, addr))
      nbf_tx_log::error($sformatf("%s: the model shows no change of 0x%03h in cycle %0d", what,
                                  addr, change));
    probes[$sformatf("%s %0d", what, o)]++;
  endtask

  // The boundary probes of a slot that ends in x. The record of the slot shows from x + 2,
  // the start of the next slot from x + 1. ERRLOG_STATUS and IRQ_STATUS change only with a
  // skipped record, and STATUS only with a next slot that fires.
  task boundary_probe(ref string pending[$], input longint x, input bit skipped,
                      input bit next_fires, input bit [11:0] counter);
    foreach (pending[j]) begin
      string kind = pending[j].substr(0, pending[j].len() - 3);
      int o = pending[j].substr(pending[j].len() - 1, pending[j].len() - 1).atoi();
      bit ok = 1'b1;
      case (kind)
        "ERRLOG_STATUS", "IRQ_STATUS record": ok = skipped;
        "STATUS slot start": ok = next_fires;
        default: ;
      endcase
      if (!ok) continue;
      pending.delete(j);
      case (kind)
        "LAST_EVENT": probe(kind, TxRegLastEvent, x + 2, o);
        "LAST_STATUS": probe(kind, TxRegLastStatus, x + 2, o);
        "counter": probe(kind, counter, x + 2, o);
        "ERRLOG_STATUS": probe(kind, TxRegErrLogStatus, x + 2, o);
        "IRQ_STATUS record": probe(kind, TxRegIrqStatus, x + 2, o);
        "STATUS slot start": probe(kind, TxRegStatus, x + 1, o);
        default: probe(kind, TxRegCurrent, x + 1, o);
      endcase
      return;
    end
  endtask

  // Every register that follows the sequencer read in the cycle before and the first cycle
  // of each kind of change, with irq_o compared in every cycle under IRQ_ENABLE 0xFF
  task regs_timing();
    string pending[$];
    string kinds[7] = '{
        "LAST_EVENT",
        "LAST_STATUS",
        "counter",
        "ERRLOG_STATUS",
        "IRQ_STATUS record",
        "STATUS slot start",
        "CURRENT"
    };
    nbf_tx_frame f = new_frame(8, 5);
    int first = env.model.slots.size();
    longint s;
    longint x;

    env.apb.write(TxRegIrqEnable, 32'hFF);
    foreach (kinds[j]) begin
      for (int o = 0; o < 2; o++) pending.push_back($sformatf("%s %0d", kinds[j], o));
    end

    // Slots of 600 cycles, fired and CRC-skipped in turn
    for (int k = 0; k < 8; k++) begin
      nbf_tx_desc d = good_desc(f, k, 0, 8, 150);
      d.enable[0] = 1'b1;
      d.delay[0] = 13'd50;
      d.interval = 600;
      if (k % 2 == 1) d.crc_xor = 32'h10;
      f.descs.push_back(d);
    end
    env.run_frame(f);
    for (int k = 0; k < 40; k++) begin
      nbf_tx_desc d = f.descs[k%8];
      env.wait_slots(first + k + 1);
      s = env.model.slot_start;
      x = env.model.due;

      // The burst two events on ends with an rlast beat held to s + 450
      if (k >= 1 && k + 2 < 40) env.mem.hold[f.addr((k+2)%8)+8*21] = s + 450;

      // The last element of a fired event drives in s + FireLatency + D + W - 1
      if (k % 2 == 0)
        probe("STATUS event end", TxRegStatus, s + TxFireLatency + d.largest_delay(env.nch) +
              d.length(), (k / 2) % 2);

      env.apb.write(TxRegIrqStatus, 32'hFF, 4'hF, s + 300);
      if (k % 8 == 7) env.apb.write(TxRegCounterClear, 32'h2);
      if (k >= 1 && k + 2 < 40) probe("STATUS burst end", TxRegStatus, s + 451, k % 2);

      if (k >= 1 && k + 1 < 40)
        boundary_probe(pending, x, k % 2 == 1, k % 2 == 1,
                       12'(TxRegCntBase + 4 * (k % 2 == 1 ? CntSkipped : CntFired)));
    end
    env.wait_quiet();
    env.mem.hold.delete();
    env.expect_that(pending.size() == 0,
                    $sformatf("%0d boundary probes not placed", pending.size()));

    // A commit while a frame runs is pending from w + 2 and until the boundary, where the
    // committed frame starts. The read right after the commit can only see w + 2.
    for (int pass = 0; pass < 2; pass++) begin
      nbf_tx_frame g = new_frame(1, 0);
      nbf_tx_frame h = new_frame(1, 0);
      longint w;
      fill_good(g, 60);
      fill_good(h, 60);
      g.descs[0].interval = 600;
      h.descs[0].interval = 600;
      env.place(h);
      env.run_frame(g);
      env.wait_slots(env.model.slots.size() + 1);
      s = env.model.slot_start;
      x = env.model.due;
      env.write_settings(h);
      w = s + 200;
      env.commit(h, w);
      probe("STATUS commit", TxRegStatus, w + 2, 1);
      probe("STATUS boundary", TxRegStatus, x + 1, pass);
      env.wait_slots(env.model.slots.size() + 1);
      env.stop();
      env.wait_quiet();
    end

    // Frame ends: RUNNING from x + 1, FRAME_DONE from x + 2. A frame started by a commit
    // in w runs from w + 2.
    for (int pass = 0; pass < 4; pass++) begin
      nbf_tx_frame g = new_frame(1, 1);
      longint w;
      fill_good(g, 60);
      g.descs[0].interval = 600;
      env.place(g);
      env.write_settings(g);
      env.apb.write(TxRegIrqStatus, 32'hFF);
      w = env.now() + 10;
      env.commit(g, w);
      probe("STATUS frame start", TxRegStatus, w + 2, 1);
      env.wait_slots(env.model.slots.size() + 1);
      x = env.model.due;
      if (pass < 2) probe("STATUS frame end", TxRegStatus, x + 1, pass);
      else probe("IRQ_STATUS frame end", TxRegIrqStatus, x + 2, pass - 2);
      env.wait_quiet();
    end

    // Synchronized inhibit from t + 2, its interrupt from t + 3
    for (int pass = 0; pass < 4; pass++) begin
      longint t = env.now() + 20;
      env.apb.write(TxRegIrqStatus, 32'hFF);
      env.pins.inhibit_pulse(t, 30);
      if (pass < 2) begin
        probe("STATUS inhibit rise", TxRegStatus, t + 2, pass);
        probe("STATUS inhibit fall", TxRegStatus, t + 32, 1 - pass);
      end else begin
        probe("IRQ_STATUS inhibit", TxRegIrqStatus, t + 3, pass - 2);
      end
      env.wait_cycles(40);
    end

    // Early syncs: an edge in t is counted and raises SYNC_EARLY from t + 5
    begin
      nbf_tx_frame g = new_frame(1, 5);
      fill_good(g, 60);
      g.descs[0].interval = 600;
      g.external = 1'b1;
      g.sync_timeout = 100;
      env.run_frame(g);
      first_sync();
      for (int k = 0; k < 4; k++) begin
        longint t;
        env.wait_slots(env.model.slots.size() + 1);
        s = env.model.slot_start;
        t = s + 200;
        env.apb.write(TxRegIrqStatus, 32'hFF, 4'hF, s + 100);
        sync_at(t, 2);
        sync_at(env.model.due - 3, 2);
        if (k < 2) probe("CNT_SYNC_EARLY", TxRegCntBase + 4 * CntSyncEarly, t + 5, k);
        else probe("IRQ_STATUS early sync", TxRegIrqStatus, t + 5, k - 2);
      end
      env.wait_slots(env.model.slots.size() + 1);
      env.wait_quiet();
    end

    finish_frame();
    foreach (probes[what]) $display("PROBE %s: %0d", what, probes[what]);
    env.expect_that(probes.size() == 36,
                    $sformatf("%0d kinds of probe, expected 36", probes.size()));
  endtask

  // Random external timing

  task external_random();
    int slots_wanted = 150;
    void'($value$plusargs("SLOTS=%d", slots_wanted));
    while (env.model.slots.size() < slots_wanted && !env.finished) begin
      nbf_tx_frame f = new_frame(rng.range(2, 8), rng.range(1, 4));
      int total = f.events * f.repeats;
      int first = env.model.slots.size();
      f.t0_offset = rng.chance(30) ? rng.range(0, 150) : 0;
      f.abort_clamp = rng.range(0, 63);
      f.fallback = rng.range(256, 700);
      f.external = 1'b1;
      f.align = rng.chance(30);
      f.sync_timeout = rng.chance(10) ? rng.range(1, 4) : rng.range(5, 300);
      f.rx_trig_default = rng.chance(70);
      for (int k = 0; k < f.events; k++) begin
        nbf_tx_desc d = good_desc(f, k, rng.range(1, 16), rng.range(1, 12), rng.range(0, 300),
                                  rng.range(0, 300));
        if (f.align) d.interval[0] = 1'b0;
        f.descs.push_back(d);
      end
      env.mem.latency = rng.range(8, 120);
      env.run_frame(f);
      for (int j = 0; j < 3; j++) sync_at(env.now() + rng.range(2, 400), rng.range(1, 4));
      for (int k = 0; k < total; k++) begin
        env.wait_slots(first + k + 1);
        if (!env.model.running) break;
        random_syncs(f);
      end
      env.wait_quiet();
    end
    env.read_all();
    env.drain_log(20);
    env.read_all();
    env.expect_that(env.model.early_syncs.size() > 0, "early syncs");
    env.expect_that(env.model.count_flag(6) > 0, "SYNC_MISSING slots");
    env.expect_that(env.model.count_flag(4) > 0, "INHIBITED slots");
    env.expect_that(env.model.count_fired() > slots_wanted / 3, "most events fire");
  endtask

  // Syncs for the next slot of the running frame and the odd inhibit
  task random_syncs(nbf_tx_frame f);
    longint s = env.model.slot_start;
    longint due = env.model.due;
    int timeout = f.sync_timeout;
    int late = timeout > 1 ? rng.range(1, timeout - 1) : 0;
    int width = rng.range(1, 4);
    case (rng.range(0, 9))
      0: sync_at(due - 3, width);
      1: sync_at(due - 3 + late, width);
      2: ;
      3: sync_at(due - 3 + timeout, width);
      4: sync_at(due - 4 + timeout, 1);
      5: sync_at(s + rng.range(2, int'(due - s) - 4), width);
      6: begin
        sync_at(s + rng.range(2, int'(due - s) - 4), 1);
        sync_at(due - 3 + late, width);
      end
      7: begin
        sync_at(due - 4, 1);
        sync_at(due - 1 + late, width);
      end
      8: for (int j = 0; j < 3; j++) sync_at(due - 3 + rng.range(-20, timeout), 1);
      default: begin
        longint up = s + rng.range(2, 40);
        sync_at(up, int'(due - up) + rng.range(-3, timeout));
      end
    endcase
    if (rng.chance(12)) begin
      if (rng.chance(50)) env.pins.inhibit_pulse(due - rng.range(0, 6), rng.range(1, 8));
      else env.pins.inhibit_pulse(s + rng.range(2, int'(due - s)), rng.range(1, 60));
    end
  endtask
endclass
