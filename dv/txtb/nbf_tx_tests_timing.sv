// Slot timing: external sync, ALIGN, the first slot, descriptor arrival and frame repeats
class nbf_tx_tests_timing extends nbf_tx_tests_desc;
  function new(nbf_tx_env env);
    super.new(env);
  endfunction

  virtual task run_more(string name, output bit found);
    found = 1'b1;
    case (name)
      "external_sync": external_sync();
      "internal_sync_ignored": internal_sync_ignored();
      "align_grid": align_grid();
      "first_slot_fallback": first_slot_fallback();
      "desc_ready_edge": desc_ready_edge();
      "frame_repeat": frame_repeat();
      "repeat_forever_stop": repeat_forever_stop();
      "commit_running": commit_running();
      "axi_stress": axi_stress();
      "first_slot_after_trigger": first_slot_after_trigger();
      "late_first_after_trigger": late_first_after_trigger();
      "stop_waiting": stop_waiting();
      "frame_wrap": frame_wrap();
      default: super.run_more(name, found);
    endcase
  endtask

  // Syncs placed around each due cycle: on time, late, early, at the timeout and missing
  task external_sync();
    nbf_tx_frame f = new_frame(6, 4);
    int plan[$];
    int timeout = 200;
    fill_good(f, 100);
    f.external = 1'b1;
    f.align = rng.chance(50);
    if (f.align) foreach (f.descs[k]) f.descs[k].interval[0] = 1'b0;
    f.sync_timeout = timeout;
    f.fallback = 400;
    env.run_frame(f);

    // Edges while the first slot is not yet due are ignored
    env.pins.sync_pulse(env.now() + 5, 3);
    env.pins.sync_pulse(env.now() + 12, 1);
    begin
      longint fs;
      env.wait_frame_start(0, fs);
    end
    while (!(env.model.entries.exists(0) && env.model.entries[0].arrived)) env.wait_cycles(1);
    env.pins.sync_pulse(env.model.entries[0].rlast_at + 2 - 3 + 40, 2);

    for (int k = 0; k < 23; k++) begin
      longint s;
      longint due;
      int scenario = k < 8 ? k : rng.range(0, 7);
      env.wait_slots(k + 1);
      s = env.model.slots[k].start;
      due = env.model.due;
      case (scenario)
        0: env.pins.sync_pulse(due - 3, 2);
        1: env.pins.sync_pulse(due - 3 + rng.range(1, timeout - 1), 2);
        2: begin
          env.pins.sync_pulse(s + rng.range(5, 100), 2);
          env.pins.sync_pulse(due - 3 + rng.range(0, 30), 2);
        end
        3: ;
        4: env.pins.sync_pulse(due - 3 + timeout, 2);
        5: env.pins.sync_pulse(due - 4, 2);
        6: env.pins.sync_pulse(due - 3 + timeout - 1, 1);
        default: begin
          env.pins.sync_pulse(due - 3 + rng.range(0, 5), 1);
          env.pins.sync_pulse(due + rng.range(2, 10), 1);
        end
      endcase
      plan.push_back(scenario);
    end
    finish_frame();
    env.expect_that(env.model.early_syncs.size() > 0, "early syncs counted");
    env.expect_that(env.model.count_flag(6) > 0, "SYNC_MISSING slots");
    env.expect_that(env.model.count_fired() > 10, "most events fire");
  endtask

  // Syncs in internal mode change nothing and are not counted
  task internal_sync_ignored();
    nbf_tx_frame f = new_frame(4, 2);
    fill_good(f);
    env.run_frame(f);
    for (int j = 0; j < 40; j++) env.pins.sync_pulse(env.now() + 20 + 60 * j, rng.range(1, 5));
    env.wait_slots(8);
    finish_frame();
    env.expect_that(env.model.early_syncs.size() == 0, "no early sync in internal mode");
    env.expect_that(env.model.count_fired() == 8, "every event fires");
  endtask

  // Slots on the sample grid: even and odd fallback intervals, external syncs on either phase
  task align_grid();
    for (int pass = 0; pass < 2; pass++) begin
      nbf_tx_frame f = new_frame(6, 2);
      fill_good(f);
      f.align = 1'b1;
      f.external = pass == 1;
      f.fallback = 301;
      f.sync_timeout = 150;
      foreach (f.descs[k]) begin
        f.descs[k].interval[0] = 1'b0;
        if (k == 2) f.descs[k].crc_xor = 32'h10;
      end
      env.run_frame(f);
      for (int k = 0; k < 12; k++) begin
        int base = env.model.slots.size();
        env.wait_slots(base + 1);
        if (f.external && k < 11) begin
          longint due = env.model.due;
          if (k % 3 != 2) env.pins.sync_pulse(due - 3 + rng.range(0, 7), 1);
        end
      end
      env.wait_quiet();
    end
    foreach (env.model.slots[j]) begin
      env.expect_that(env.model.slots[j].start % 2 == (env.pins.phase ? 0 : 1) ||
                      env.model.slots[j].flags[0] && env.model.slots[j].event_no == 0,
                      $sformatf("slot %0d on the sample grid", j));
    end
    finish_frame();
  endtask

  // The slave never takes the address: every slot is NOT_READY, the first one at F + FALLBACK_INTERVAL
  task first_slot_fallback();
    nbf_tx_frame f = new_frame(3, 0);
    fill_good(f);
    f.fallback = 600;
    env.mem.never_answer = 1'b1;
    env.need_driven = 1'b0;
    env.run_frame(f);
    env.wait_slots(5);
    env.expect_that(env.model.slots[0].start == env.model.frame_starts[0] + 600,
                    "first slot at F + FALLBACK_INTERVAL");
    env.stop();
    env.wait_cycles(1000);
    env.read_all();
    env.mem.never_answer = 1'b0;
    env.wait_quiet();
    finish_frame();
    env.expect_that(env.model.count_flag(0) == 5, "five NOT_READY slots");
  endtask

  // The last beat of a descriptor two cycles and one cycle before its slot, and the
  // first slot's descriptor at the fallback limit
  task desc_ready_edge();
    nbf_tx_frame f;
    int rounds = 4;
    for (int r = 0; r < rounds; r++) begin
      longint fs;
      f = new_frame(4, 1);
      fill_good(f, 50);
      f.fallback = 400;
      env.place(f);
      env.mem.hold[f.addr(0)+8*21] = 64'h7FFF_FFFF_FFFF_FFFF;
      env.mem.hold[f.addr(2)+8*21] = 64'h7FFF_FFFF_FFFF_FFFF;
      env.write_settings(f);
      env.commit(f);
      env.wait_frame_start(r, fs);
      env.mem.hold[f.addr(0)+8*21] = fs + 400 - 2 + (r % 2);
      env.wait_slots(env.model.slots.size() + 2);
      env.mem.hold[f.addr(2)+8*21] = env.model.due - 2 + (r / 2);
      env.wait_quiet();
    end
    finish_frame();
    for (int r = 0; r < rounds; r++) begin
      nbf_tx_rec_t first = env.model.records[4*r];
      nbf_tx_rec_t third = env.model.records[4*r+2];
      env.expect_that(first.flags == (r % 2 ? 8'h01 : 8'h00), $sformatf("round %0d first slot", r));
      env.expect_that(third.flags == (r / 2 ? 8'h01 : 8'h00), $sformatf("round %0d third slot", r));
    end
  endtask

  task frame_repeat();
    nbf_tx_frame f = new_frame(3, 3);
    bit [31:0] v;
    fill_good(f);
    env.run_frame(f);
    for (int k = 1; k <= 9; k++) begin
      env.wait_slots(k);
      env.wait_cycles(6);
      env.apb.read(TxRegCurrent, v);
      env.apb.read(TxRegLastEvent, v);
      env.apb.read(TxRegStatus, v);
    end
    finish_frame();
    env.expect_that(env.model.records.size() == 9 && env.model.records[8].frame == 2,
                    "three frames of three events");
  endtask

  // FRAME_REPEAT 0 plays until STOP
  task repeat_forever_stop();
    nbf_tx_frame f = new_frame(2, 0);
    fill_good(f);
    env.run_frame(f);
    env.wait_slots(11);
    env.wait_cycles(30);
    env.stop();
    finish_frame();
    env.expect_that(env.model.records.size() == 11, "STOP ends the frame after the current slot");
  endtask

  // A commit while a frame runs starts the new frame at the next slot boundary
  task commit_running();
    nbf_tx_frame a = new_frame(3, 0);
    nbf_tx_frame b = new_frame(2, 2);
    fill_good(a);
    fill_good(b);
    env.place(b);
    env.run_frame(a);
    env.wait_slots(4);
    env.write_settings(b);
    env.commit(b);
    env.wait_cycles(20);
    env.apb.write(TxRegFrameEvents, 32'd7);
    finish_frame();
    env.expect_that(env.model.frame_starts.size() == 2, "second frame started");
    env.expect_that(env.model.records.size() == 8, "four slots of each frame");
  endtask

  // rvalid gaps, arready delays and latency changes while frames run
  task axi_stress();
    nbf_tx_frame f = new_frame(8, 3);
    fill_good(f, 200);
    foreach (f.descs[k]) f.descs[k].interval = 24'(f.descs[k].interval + rng.range(0, 300));
    env.mem.gap_percent = 30;
    env.mem.arready_delay = 3;
    env.run_frame(f);
    for (int k = 1; k <= 24; k++) begin
      env.wait_slots(k);
      env.mem.latency = rng.range(1, 250);
      env.mem.gap_percent = rng.range(0, 70);
      env.mem.arready_delay = rng.range(0, 20);
    end
    finish_frame();
  endtask

  // ABORT right after a slot whose trigger lies far ahead, then a new frame at once:
  // its first slot waits for that trigger
  task first_slot_after_trigger();
    nbf_tx_frame f = new_frame(2, 0);
    nbf_tx_frame g = new_frame(2, 1);
    longint trig_at;
    f.t0_offset = 1500;
    fill_good(f, 60);
    foreach (f.descs[k]) f.descs[k].rx_trig = 1'b1;
    fill_good(g, 60);
    env.place(g);
    env.run_frame(f);
    env.wait_slots(2);
    trig_at = env.model.slot_start + 4 + 1500;
    env.wait_cycles(20);
    env.abort_frame();
    env.write_settings(g);
    env.commit(g);
    env.wait_slots(env.model.slots.size() + 2);
    finish_frame();
    env.expect_that(env.model.slots[2].start > trig_at, "first slot after the old trigger");
  endtask

  // As above in external mode, with descriptor 0 of the new frame held past F + FALLBACK_INTERVAL
  // but ready before the old trigger. Slot 0 begins in the cycle after that trigger without
  // waiting for a sync, and it fires because its descriptor is ready by then.
  task late_first_after_trigger();
    nbf_tx_frame f = new_frame(2, 0);
    nbf_tx_frame g = new_frame(2, 1);
    longint trig_at;
    longint fs;
    f.t0_offset = 1500;
    fill_good(f, 60);
    foreach (f.descs[k]) f.descs[k].rx_trig = 1'b1;
    fill_good(g, 60);
    g.fallback = 300;
    g.t0_offset = 0;
    g.external = 1'b1;
    env.place(g);
    env.mem.hold[g.addr(0)+8*21] = 64'h7FFF_FFFF_FFFF_FFFF;
    env.run_frame(f);
    env.wait_slots(2);
    trig_at = env.model.slot_start + 4 + 1500;
    env.wait_cycles(20);
    env.abort_frame();
    env.write_settings(g);
    env.commit(g);
    env.wait_frame_start(1, fs);
    env.mem.hold[g.addr(0)+8*21] = fs + 400;
    env.wait_slots(env.model.slots.size() + 2);
    finish_frame();
    env.expect_that(fs + 402 < trig_at, "descriptor 0 ready before the old trigger");
    env.expect_that(env.model.slots[2].start == trig_at + 1, "slot 0 in the cycle after the trigger");
    env.expect_that(env.model.records[2].fired && env.model.records[2].flags == '0,
                    "slot 0 fires without flags");
  endtask

  // STOP while the frame waits for its first slot
  task stop_waiting();
    nbf_tx_frame f = new_frame(2, 1);
    fill_good(f);
    f.fallback = 500;
    env.need_driven = 1'b0;
    env.mem.latency = 200;
    env.run_frame(f);
    env.wait_cycles(60);
    env.stop();
    finish_frame();
    env.need_records = 1'b0;
  endtask

  // One event of 256 cycles per frame, played until 65,536 frames have passed, takes the
  // 16-bit frame number through 0xFFFF to 0. Around the wrap the record registers are
  // read in every slot, and the slots of frames 0xFFFF and 0 are inhibited, so their
  // records also go through the error log.
  task frame_wrap();
    localparam int Wrap = 65536;
    nbf_tx_frame f = new_frame(1, 0);
    nbf_tx_desc d = good_desc(f, 0, 2, 4, 60, 0);
    bit [31:0] v;
    d.enable[0] = 1'b1;
    d.interval = 256;
    f.descs.push_back(d);
    env.expect_that(d.min_interval(env.nch, 0) <= 256, "span fits 256");
    env.limit_cycles = 256 * longint'(Wrap + 64) + 100_000;
    env.run_frame(f);

    for (int j = Wrap - 4; j < Wrap + 4; j++) begin
      longint x;
      env.wait_slots(j + 1, env.limit_cycles);
      x = env.model.due;
      if (j == Wrap - 2 || j == Wrap - 1) env.pins.inhibit_pulse(x - 6, 5);
      env.apb.read(TxRegCurrent, v, env.model.slot_start + 8);
      env.apb.read(TxRegLastEvent, v);
      env.apb.read(TxRegLastStatus, v);
      env.apb.read(TxRegErrLogStatus, v);
    end
    env.stop();
    finish_frame();

    // The model follows the same frame numbers and addresses
    for (int j = Wrap - 4; j < Wrap + 4; j++) begin
      nbf_tx_rec_t r = env.model.records[j];
      bit skipped = j == Wrap - 1 || j == Wrap;
      env.expect_that(r.frame == 16'(j) && r.event_no == 0 && r.fired == !skipped &&
                      r.flags == (skipped ? 8'h10 : 8'h00),
                      $sformatf("record of slot %0d: frame %0d fired %0b flags 0x%02h", j,
                                r.frame, r.fired, r.flags));
    end
    foreach (env.model.fetched[k]) begin
      if (env.model.fetched[k].seq < Wrap - 4 || env.model.fetched[k].seq >= Wrap + 4) continue;
      env.expect_that(env.model.fetched[k].addr == f.addr(0),
                      $sformatf("descriptor of slot %0d read at 0x%08h",
                                env.model.fetched[k].seq, env.model.fetched[k].addr));
    end
    env.expect_that(env.model.fetched.size() >= Wrap + 4, "a descriptor for every slot");
    env.expect_that(env.model.fetch_errors == 0, "every read address as specified");
    env.expect_that(env.model.count_flag(4) == 2, "two inhibited slots");
    $display("WRAP %0d slots, %0d descriptors, %0d cycles", env.model.slots.size(),
             env.model.fetched.size(), env.now());
  endtask
endclass
