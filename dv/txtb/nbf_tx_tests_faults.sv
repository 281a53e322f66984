// Random campaign: corrupted descriptor words, error responses, inhibits and early syncs
class nbf_tx_tests_faults extends nbf_tx_tests_regs;
  // Descriptors damaged by the campaign, by address, and the counts it reports
  bit damaged_addr[bit [31:0]];
  int events;
  int damaged;
  int flagged;
  int clean;
  int exact;
  int corrupted_words;
  int error_beats;
  nbf_tx_frame played[$];
  bit clean_only;

  function new(nbf_tx_env env);
    super.new(env);
  endfunction

  virtual task run_more(string name, output bit found);
    found = 1'b1;
    case (name)
      "fault_campaign": fault_campaign();
      "random_frames": begin
        clean_only = 1'b1;
        fault_campaign();
        env.expect_that(damaged == 0 && clean > 0, "clean random frames");
      end
      default: super.run_more(name, found);
    endcase
  endtask

  function nbf_tx_frame campaign_frame();
    nbf_tx_frame f = new_frame(rng.range(2, 12), rng.range(1, 4));
    f.t0_offset = rng.chance(30) ? rng.range(0, 200) : 0;
    f.dead_time = rng.range(0, 15);
    f.max_on = rng.range(200, 2047);
    f.abort_clamp = rng.range(0, 63);
    f.fallback = rng.range(200, 900);
    f.external = rng.chance(35);
    f.align = rng.chance(30);
    f.sync_timeout = rng.range(20, 400);
    f.rx_trig_default = rng.chance(70);
    for (int k = 0; k < f.events; k++) begin
      nbf_tx_desc d = good_desc(f, k, rng.range(1, 32), rng.range(1, 63) % 20 + 1,
                                rng.chance(10) ? 8191 : rng.range(0, 400), rng.range(0, 400));
      if (f.align) d.interval[0] = 1'b0;
      f.descs.push_back(d);
    end
    return f;
  endfunction

  // One word in 1,000 corrupted, and an error response on about one descriptor in 50
  function void damage(nbf_tx_frame f);
    foreach (f.descs[k]) begin
      bit [31:0] addr = f.addr(k);
      for (int j = 0; j < 22; j++) begin
        if (rng.range(0, 999) == 0) begin
          bit [63:0] flip = 64'd1 << rng.range(0, 63);
          if (rng.chance(30)) flip |= 64'd1 << rng.range(0, 63);
          env.mem.poke(addr + 32'(8 * j), env.mem.peek(addr + 32'(8 * j)) ^ flip);
          damaged_addr[addr] = 1'b1;
          corrupted_words++;
        end
      end
      if (rng.range(0, 49) == 0) begin
        env.mem.resp[addr+32'(8*rng.range(0, 21))] = rng.chance(50) ? 2'b10 : 2'b11;
        damaged_addr[addr] = 1'b1;
        error_beats++;
      end
    end
  endfunction

  task fault_campaign();
    int slots_wanted = 300;
    int frames;
    void'($value$plusargs("SLOTS=%d", slots_wanted));
    if ($test$plusargs("PLANT")) env.sb.plant_from = 5000;
    while (env.model.slots.size() < slots_wanted && !env.finished) begin
      nbf_tx_frame f = campaign_frame();
      int total = f.events * f.repeats;
      int first = env.model.slots.size();
      env.mem.latency = rng.range(8, 200);
      env.mem.gap_percent = rng.chance(50) ? rng.range(0, 60) : 0;
      env.mem.arready_delay = rng.range(0, 8);
      env.place(f);
      if (!clean_only) damage(f);
      played.push_back(f);
      env.write_settings(f);
      env.commit(f);
      frames++;
      for (int k = 0; k < total; k++) begin
        longint due;
        env.wait_slots(first + k + 1);
        if (!env.model.running) break;
        due = env.model.due;
        if (f.external) begin
          if (rng.chance(85)) env.pins.sync_pulse(due - 3 + rng.range(0, f.sync_timeout / 2), 2);
          if (rng.chance(20)) env.pins.sync_pulse(env.model.slot_start + rng.range(5, 200), 1);
        end else if (rng.chance(10)) begin
          env.pins.sync_pulse(env.now() + rng.range(5, 100), 1);
        end
        if (rng.chance(4)) env.pins.inhibit_pulse(env.model.slot_start + rng.range(-4, 300),
                                                  rng.range(1, 40));
        if (rng.chance(1) && k > 1) begin
          env.wait_cycles(rng.range(1, 200));
          if (rng.chance(50)) env.stop();
          else env.abort_frame();
          break;
        end
      end
      env.wait_quiet();
    end
    env.read_all();
    env.drain_log(20);
    env.read_all();
    tally(frames);
  endtask

  // Damage by address is the campaign's own record, independent of the model's checks
  function void tally(int frames);
    nbf_tx_rec_t r[$] = env.model.records;
    int aborted = 0;
    foreach (r[j]) begin
      int i = 0;
      bit [31:0] addr;
      while (i + 1 < env.model.frame_starts.size() && env.model.frame_starts[i+1] <= r[j].start) i++;
      addr = played[i].addr(int'(r[j].event_no));
      events++;
      if (damaged_addr.exists(addr)) begin
        damaged++;
        if (!r[j].fired && r[j].flags != 0) flagged++;
        else nbf_tx_log::error($sformatf("damaged descriptor 0x%08h fired in slot %0d", addr, j));
      end
      if (r[j].fired && r[j].flags == 0) begin
        clean++;
        if (!env.sb.mismatch_slot.exists(r[j].start)) exact++;
      end
      if (r[j].flags[7]) aborted++;
    end
    $display("CAMPAIGN events=%0d damaged=%0d flagged=%0d clean=%0d exact=%0d mismatches=%0d hangs=%0d unexpected_drive=%0d frames=%0d corrupted_words=%0d error_beats=%0d aborted=%0d",
             events, damaged, flagged, clean, exact, env.sb.level_mismatches + env.sb.trig_mismatches,
             env.hangs, env.sb.unexpected_drive, frames, corrupted_words, error_beats, aborted);
  endfunction
endclass
