// Inhibit, STOP, ABORT and COMMIT against slot starts and fetches, and resets
class nbf_tx_tests_abort extends nbf_tx_tests_timing;
  function new(nbf_tx_env env);
    super.new(env);
  endfunction

  virtual task run_more(string name, output bit found);
    found = 1'b1;
    case (name)
      "inhibit_idle": inhibit_idle();
      "inhibit_mid_event": inhibit_mid_event();
      "abort_clamp_busy": abort_clamp_busy();
      "ctrl_at_slot": ctrl_at_slot();
      "ctrl_mid_burst": ctrl_mid_burst();
      "reset_midburst": reset_midburst();
      "random_state": random_state();
      default: super.run_more(name, found);
    endcase
  endtask

  // Span of a descriptor as the model will see it
  function int span_of(nbf_tx_desc d);
    return 4 + d.largest_delay(env.nch) + d.length();
  endfunction

  // Pulser outputs that drive after an abort is applied, counted from the samples
  int late_drive;
  int clamp_cycles;

  task watch_safe(longint from, int cycles);
    env.wait_until(from + 1);
    repeat (cycles) begin
      @(env.mon.stepped);
      if ((env.mon.last.pos | env.mon.last.neg) != 0) late_drive++;
      if (env.mon.last.clamp != 0) clamp_cycles++;
    end
  endtask

  // Inhibit on an idle array, between events and across a slot start
  task inhibit_idle();
    nbf_tx_frame f = new_frame(6, 1);
    bit [31:0] v;
    fill_good(f, 40);
    env.pins.inhibit_pulse(env.now() + 10, 30);
    env.wait_cycles(25);
    env.apb.read(TxRegStatus, v);
    env.wait_cycles(40);
    env.read_all();
    env.apb.write(TxRegIrqStatus, 32'hFF);
    env.run_frame(f);
    for (int k = 1; k < 6; k++) begin
      longint s;
      longint due;
      env.wait_slots(k);
      s = env.model.slots[k-1].start;
      due = env.model.due;
      case (k)
        1: env.pins.inhibit_pulse(s + span_of(f.descs[0]) + 2, 10);
        2: env.pins.inhibit_pulse(due - 3, 2);
        3: env.pins.inhibit_pulse(due - 2, 1);
        4: env.pins.inhibit_pulse(due - 40, 39);
        default: env.pins.inhibit_pulse(due - 50, 100);
      endcase
      if (k == 5) begin
        env.wait_until(due - 30);
        env.apb.read(TxRegStatus, v);
      end
    end
    finish_frame();
    env.expect_that(env.model.count_flag(4) >= 2, "slots skipped for the inhibit");
  endtask

  // Inhibit rising at points of an event from before its slot to its last cycle
  task inhibit_mid_event();
    nbf_tx_frame f = new_frame(16, 1);
    int offsets[$];
    f.abort_clamp = 12;
    for (int k = 0; k < f.events; k++) begin
      nbf_tx_desc d = good_desc(f, k, rng.range(3, 10), 10, 150);
      d.enable[0] = 1'b1;
      f.descs.push_back(d);
    end
    env.run_frame(f);
    for (int k = 1; k < f.events; k++) begin
      longint due;
      int span = span_of(f.descs[k]);
      int o;
      env.wait_slots(k);
      due = env.model.due;
      case (k)
        1: o = -3;
        2: o = -2;
        3: o = -1;
        4: o = 0;
        5: o = 1;
        6: o = span - 5;
        7: o = span - 4;
        8: o = span / 2;
        9: o = 4 + int'(f.descs[k].delay[0]) - 4;
        10: o = 4 + int'(f.descs[k].delay[0]) - 3;
        default: o = rng.range(0, span);
      endcase
      offsets.push_back(o);
      env.pins.inhibit_pulse(due + o, rng.range(1, 12));
      if (o >= -1) watch_safe(due + o + 4, 12);
    end
    finish_frame();
    $display("MEASURED inhibit_mid_event pulser cycles driven after the abort: %0d", late_drive);
    env.expect_that(late_drive == 0, "no element drives after an abort is applied");
    env.expect_that(clamp_cycles > 0, "abort clamps seen");
    env.expect_that(env.model.count_flag(7) >= 5, "aborted events");
  endtask

  // Interval 256, ABORT_CLAMP 63, inhibit late in the event: the next slot is BUSY
  task abort_clamp_busy();
    nbf_tx_frame f = new_frame(4, 1);
    f.abort_clamp = 63;
    for (int k = 0; k < f.events; k++) begin
      nbf_tx_desc d = new();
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
      env.expect_that(d.min_interval(env.nch, 0) == 256 && span_of(d) == 240, "span 240");
      f.descs.push_back(d);
    end
    env.run_frame(f);
    env.wait_slots(2);
    env.pins.inhibit_pulse(env.model.slots[1].start + 200, 2);
    finish_frame();
    env.expect_that(env.model.records[1].flags == 8'h90, "second event aborted by the inhibit");
    env.expect_that(env.model.records[2].flags == 8'h20, "third slot BUSY");
    env.expect_that(env.model.records[3].flags == 8'h00, "fourth event fires");
  endtask

  // CTRL writes acting from two cycles before to two cycles after a slot start
  task ctrl_at_slot();
    int actions[3] = '{1, 2, 3};
    foreach (actions[a]) begin
      for (int d = -2; d <= 2; d++) begin
        nbf_tx_frame f = new_frame(3, 0);
        nbf_tx_frame g;
        longint due;
        longint w;
        int first_record;
        int frames_before;
        fill_good(f, 80);
        frames_before = env.model.frame_starts.size();
        first_record = env.model.records.size();
        env.run_frame(f);
        env.wait_slots(env.model.slots.size() + 2);
        due = env.model.due;
        w = due + d - 1;
        case (actions[a])
          1: begin
            g = new_frame(2, 1);
            fill_good(g, 80);
            env.place(g);
            env.write_settings(g);
            env.commit(g, w);
          end
          2: env.stop(w);
          default: env.abort_frame(w);
        endcase
        if (actions[a] == 1) env.wait_frame_start(env.model.frame_starts.size(), w);
        env.wait_quiet();
        if (actions[a] == 1 && env.model.running) env.stop();
        env.wait_quiet();
        env.read_all();
        env.drain_log();
        meeting_outcome(actions[a], d, due, first_record, frames_before);
      end
    end
    finish_frame();
  endtask

  // The meeting table: which slots of the first frame began, and where a commit took over
  function void meeting_outcome(int action, int d, longint due, int first_record,
                                int frames_before);
    int slots_run = 0;
    string what = $sformatf("%s acting %0d cycles from the slot start", action == 1 ? "COMMIT" :
                            action == 2 ? "STOP" : "ABORT", d);
    for (int j = first_record; j < env.model.records.size(); j++) begin
      if (env.model.frame_starts.size() == frames_before + 1 ||
          env.model.records[j].start < env.model.frame_starts[frames_before+1])
        slots_run++;
    end
    if (action == 1) begin
      longint next = env.model.frame_starts[frames_before+1];
      env.expect_that(d < 0 ? next == due : next > due, {what, ": new frame at the right boundary"});
    end else begin
      env.expect_that(slots_run == (d >= 0 && !(action == 3 && d == 0) ? 3 : 2),
                      {what, ": slots of the frame"});
      if (action == 3 && d > 0)
        env.expect_that(env.model.records[env.model.records.size()-1].flags[7],
                        {what, ": fired slot aborted"});
    end
  endfunction

  // STOP, ABORT and COMMIT while a burst is half delivered
  task ctrl_mid_burst();
    for (int a = 1; a <= 3; a++) begin
      nbf_tx_frame f = new_frame(4, 0);
      nbf_tx_frame g;
      longint s;
      longint fs;
      int interval;
      fill_good(f, 80);
      foreach (f.descs[k]) f.descs[k].interval = 24'(f.descs[k].interval + 150);
      env.run_frame(f);
      env.wait_slots(env.model.slots.size() + 2);
      s = env.model.slot_start;
      interval = int'(env.model.due - s);

      // The burst of the descriptor two events on holds at beat 10
      env.mem.hold[f.addr((env.model.seq + 1) % 4)+8*10] = s + interval + 40;
      env.wait_until(s + 100);
      env.expect_that(env.model.burst_out, "burst outstanding");
      case (a)
        1: begin
          g = new_frame(2, 1);
          fill_good(g, 80);
          env.place(g);
          env.write_settings(g);
          env.commit(g);
          env.wait_frame_start(env.model.frame_starts.size(), fs);
          env.expect_that(env.model.burst_out, "burst outstanding at the frame start");
        end
        2: env.stop();
        default: env.abort_frame();
      endcase
      env.wait_quiet();
      if (env.model.running) env.stop();
      env.wait_quiet();
      env.read_all();
      env.drain_log();
    end
    finish_frame();
    env.expect_that(env.model.drained_bursts >= 3, "bursts drained");
  endtask

  // Reset of the block alone with a burst half delivered, then APB in the first cycle after it.
  // An inhibit held high across the release counts as a rising edge in that cycle.
  task reset_midburst();
    nbf_tx_frame f = new_frame(4, 0);
    bit [31:0] v;
    longint rise;
    fill_good(f, 80);
    env.mem.gap_percent = 50;
    env.run_frame(f);
    env.wait_slots(3);
    while (!(env.model.burst_out && env.model.burst_beats >= 4)) env.wait_cycles(1);
    rise = env.now() + 5;
    env.pins.inhibit_pulse(rise - 3, 8);
    fork
      env.pulse_reset(env.now() + 1, 4);
      begin
        env.wait_until(rise - 1);
        env.apb.read(TxRegId, v);
        env.expect_that(env.apb.last_access == rise + 3,
                        $sformatf("read held over the reset completes in cycle %0d, the first after it",
                                  rise + 3));
      end
    join
    env.apb.write(TxRegFrameBase, 32'h0012_3400, 4'hF, rise + 6);
    env.apb.read(TxRegFrameBase, v);
    env.apb.read(TxRegIrqStatus, v);
    env.expect_that(v[IrqInhibit], "inhibit held across the release raises INHIBIT");
    env.read_all();
    env.expect_that(env.model.frame_starts.size() == 1 && !env.model.running, "reset ends the frame");
    env.mem.gap_percent = 0;
    f = new_frame(3, 1);
    fill_good(f, 80);
    env.run_frame(f);
    env.wait_slots(env.model.slots.size() + 3);
    finish_frame();
  endtask

  // Registers straight out of a reset with random flop contents, twice
  task random_state();
    nbf_tx_frame f;
    env.read_all();
    f = new_frame(3, 0);
    fill_good(f);
    env.run_frame(f);
    env.wait_slots(2);
    env.wait_cycles(rng.range(1, 100));
    env.pulse_reset(env.now() + 1, rng.range(2, 6));
    env.wait_cycles(3);
    env.read_all();
    f = new_frame(2, 1);
    fill_good(f);
    env.run_frame(f);
    env.wait_slots(env.model.slots.size() + 2);
    finish_frame();
  endtask
endclass
