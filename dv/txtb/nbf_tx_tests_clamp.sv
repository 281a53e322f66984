// Abort clamps that end around the next slot start
class nbf_tx_tests_clamp extends nbf_tx_tests_edges;
  function new(nbf_tx_env env);
    super.new(env);
  endfunction

  virtual task run_more(string name, output bit found);
    found = 1'b1;
    case (name)
      "clamp_ends_at_slot": clamp_ends_at_slot();
      default: super.run_more(name, found);
    endcase
  endtask

  // Positive 40, off 20, negative 40, off 20, positive 60, with the last step
  // covering the final 60 cycles of every element
  function nbf_tx_desc clamp_desc(int k);
    nbf_tx_desc d = new();
    int levels[5] = '{1, 0, 2, 0, 1};
    int holds[5] = '{40, 20, 40, 20, 60};
    d.index = 16'(k);
    d.steps = 5;
    foreach (levels[i]) begin
      d.level[i] = 2'(levels[i]);
      d.hold[i]  = 6'(holds[i]);
    end
    d.invert = k % 2 == 1;
    d.rx_trig = 1'b1;

    // Elements near the largest delay still drive late in the slot, the others are done
    for (int e = 0; e < 64; e++) begin
      d.enable[e] = 1'b0;
      d.delay[e] = 13'(rng.range(0, 56));
      d.reserved[e] = 2'd0;
    end
    d.enable[0] = 1'b1;
    d.delay[0] = 13'd56;
    d.enable[3] = 1'b1;
    d.delay[3] = 13'd55;
    d.enable[env.nch-1] = 1'b1;
    d.delay[env.nch-1] = 13'd54;
    d.enable[1] = 1'b1;
    d.delay[1] = 13'd0;
    d.enable[env.nch/2] = 1'b1;
    d.delay[env.nch/2] = 13'd20;
    d.interval = 256;
    return d;
  endfunction

  // An inhibit in slot k places the abort clamp so that it ends at S(k+1) + offset.
  // Ending at S(k+1) - 1 or earlier lets slot k+1 fire, ending at S(k+1) makes it BUSY.
  task clamp_ends_at_slot();
    nbf_tx_frame f = new_frame(10, 1);
    int offsets[3] = '{-1, 0, -2};
    int placed[3] = '{1, 4, 7};
    f.abort_clamp = 20;
    for (int k = 0; k < f.events; k++) f.descs.push_back(clamp_desc(k));
    foreach (f.descs[k])
      env.expect_that(f.descs[k].min_interval(env.nch, 0) == 256 && span_of(f.descs[k]) == 240,
                      "span 240 in a slot of 256");
    env.run_frame(f);

    foreach (placed[p]) begin
      int k = placed[p];
      longint due;
      longint rise;
      longint applied;
      int clamped = 0;
      bit ends_right = 1'b1;
      env.wait_slots(k + 1);
      due = env.model.due;
      applied = due + offsets[p] - f.abort_clamp + 1;
      rise = applied - TxInhibitLatency;
      env.pins.inhibit_pulse(rise, rng.range(1, 2));
      $display("PLACEMENT slot %0d at %0d, inhibit rising in %0d, clamp %0d to %0d, next slot due %0d",
               k, env.model.slots[k].start, rise, applied, applied + f.abort_clamp - 1, due);

      // The model must clamp some elements from the applied cycle to the intended end
      env.wait_until(applied + 1);
      for (int e = 0; e < env.nch; e++) begin
        if (env.model.array.clamp_from[e] == applied) begin
          clamped++;
          if (env.model.array.clamp_to[e] != due + offsets[p]) ends_right = 1'b0;
        end
      end
      env.expect_that(clamped == 3 && ends_right,
                      $sformatf("slot %0d: three elements clamped up to %0d, %0d clamped", k,
                                due + offsets[p], clamped));
    end
    env.wait_slots(f.events);
    finish_frame();

    foreach (placed[p]) begin
      int k = placed[p];
      nbf_tx_rec_t aborted = env.model.records[k];
      nbf_tx_rec_t next = env.model.records[k+1];
      string where = $sformatf("clamp ending %0d cycles from slot %0d", offsets[p], k + 1);
      env.expect_that(aborted.event_no == k && aborted.fired && aborted.flags == 8'h90,
                      $sformatf("%s: event %0d aborted by the inhibit", where, k));
      if (offsets[p] < 0)
        env.expect_that(next.event_no == k + 1 && next.fired && next.flags == 8'h00,
                        $sformatf("%s: event %0d fires", where, k + 1));
      else
        env.expect_that(next.event_no == k + 1 && !next.fired && next.flags == 8'h20,
                        $sformatf("%s: slot %0d BUSY", where, k + 1));
    end
    env.expect_that(env.model.records.size() == f.events, "ten records");
    env.expect_that(env.model.count_fired() == f.events - 1, "every event but one fires");
  endtask
endclass
