// Skip qualifier trig_skip_i: lines of triggers for skipped transmit events end with TX_SKIPPED
class nbf_tests_skip extends nbf_tests_soak;

  localparam bit [15:0] Skipped = 16'(1 << FlagTxSkipped);
  localparam bit [15:0] Cut = 16'(1 << FlagAborted);
  localparam bit [15:0] Emptied = 16'((1 << FlagAborted) | (1 << FlagEmpty));
  localparam bit [15:0] Missing = 16'(1 << FlagMissingTrigger);
  localparam bit [11:0] RegCntTxSkipped = 12'(RegCntBase + 4 * (2 + FlagTxSkipped));

  function new(nbf_env env);
    super.new(env);
  endfunction

  virtual task run_extra(string name, output bit found);
    found = 1'b1;
    case (name)
      "skip_normal": skip_normal();
      "skip_cut": skip_cut();
      "skip_ignored": skip_ignored();
      "skip_watchdog": skip_watchdog();
      "skip_stream": skip_stream();
      default: super.run_extra(name, found);
    endcase
  endtask

  // Flags of every planned line, with the model's expectation pinned where the test knows more
  function void expect_flags(string test, bit [15:0] expected[$]);
    if (env.lines.size() != expected.size())
      nbf_log::error($sformatf(
                     "%s: %0d lines planned, meant %0d", test, env.lines.size(), expected.size()));
    check_plan(test, expected);
  endfunction

  // Counters, last status, error log and interrupt status after every end-of-line beat is out.
  // Only the lines of the plan are counted, so a test calls this once at the end.
  task check_statistics(string test);
    int lines = 0;
    int damaged = 0;
    int per_flag[14];
    int logged[$];
    bit [31:0] value;
    if (env.model_only) return;
    foreach (per_flag[f]) per_flag[f] = 0;
    foreach (env.lines[j]) begin
      nbf_line ln = env.lines[j];
      if (!ln.eol_seen) continue;
      lines++;
      if (ln.seen_flags != 0) begin
        damaged++;
        logged.push_back(j);
      end
      for (int f = 0; f < 14; f++) if (ln.seen_flags[f]) per_flag[f]++;
    end
    expect_value(RegCntBase, 32'(lines), '1, {test, ": CNT_LINES"});
    expect_value(12'(RegCntBase + 4), 32'(damaged), '1, {test, ": CNT_DAMAGED"});
    for (int f = 0; f < 14; f++)
      expect_value(12'(RegCntBase + 8 + 4 * f), 32'(per_flag[f]), '1,
                   $sformatf("%s: counter of flag %0d", test, f));
    expect_value(RegCntTxSkipped, 32'(per_flag[FlagTxSkipped]), '1, {test, ": CNT_TX_SKIPPED"});
    for (int j = env.lines.size() - 1; j >= 0; j--) begin
      if (!env.lines[j].eol_seen) continue;
      expect_value(RegLastStatus, {env.lines[j].seen_flags, 16'(env.lines[j].line_no)}, '1,
                   {test, ": LAST_STATUS"});
      break;
    end

    // The log holds the first 16 damaged lines, flags 13:0 in bits 29:16
    for (int k = 0; k < 16 && k < logged.size(); k++) begin
      nbf_line ln = env.lines[logged[k]];
      expect_value(RegErrLogPop, {1'b1, 1'b0, ln.seen_flags[13:0], 16'(ln.line_no)}, '1,
                   $sformatf("%s: error log entry %0d", test, k));
    end

    // Every flag raises LINE_DAMAGED, and TX_SKIPPED nothing else
    env.apb.read(RegIrqStatus, value);
    if (value[1] != (damaged > 0))
      nbf_log::error($sformatf("%s: IRQ_STATUS 0x%08h, %0d damaged lines", test, value, damaged));
    if (per_flag[FlagTxSkipped] == 0)
      nbf_log::error($sformatf("%s: no line ended with TX_SKIPPED", test));
  endtask

  // Qualified lines that are not cut, each checked bit-exact: the qualifier with the pulse in
  // either phase, only in the other cycle of the trigger's period, and with a long pulse. Qualifier
  // levels in the periods next to a trigger, and alone between lines, change nothing.
  task skip_normal();
    int len = 200;
    int spacing = len + Gap + 90;
    int w[8];
    bit [15:0] expected[$];
    nbf_frame f;
    if (!require(16, 2)) return;
    f = new_frame(1, 1'b0, 0, 16, len);
    for (int k = 0; k < 8; k++) f.tables.push_back(random_table(f, 12));
    env.mem.latency = 24;
    env.sink.mode = ReadyRandom;
    w[0] = first_trigger(f.tables[0]);
    for (int k = 1; k < 8; k++) w[k] = w[k-1] + spacing;
    setup(f, w[7] + Lag + len + 700);
    env.stim.fill_noise(rng, 6000);
    env.apb.write(RegIrqEnable, 32'h2);

    // Lines 0 and 1: the qualifier high with the pulse, in phase 0 and in phase 1
    void'(env.plan_trigger(w[0], 1'b0, SkipWith));
    void'(env.plan_trigger(w[1], 1'b1, SkipWith));

    // Lines 2 and 3: the qualifier only in the other cycle of the trigger's period
    void'(env.plan_trigger(w[2], 1'b0, SkipOther));
    void'(env.plan_trigger(w[3], 1'b1, SkipOther));

    // Line 4: qualifier pulses in the cycle before the period and in the cycle after it, and
    // alone between lines, so the line is clean
    env.plan_skip_pulse(w[4] - 60, 1'b0);
    env.plan_skip_pulse(w[4] - 30, 1'b1);
    env.plan_skip_pulse(w[4] - 1, 1'b1);
    void'(env.plan_trigger(w[4], 1'b0));
    env.plan_skip_pulse(w[4] + 1, 1'b0);

    // Line 5: a level that rises in phase 1 and is still high in the next period, where the
    // qualifier comes too late for it
    void'(env.plan_trigger(w[5], 1'b1));
    env.trig.width_of[env.stim.trig_index.size()-1] = 2;
    env.plan_skip_pulse(w[5] + 1, 1'b0);

    // Line 6: a level of five cycles with the qualifier all along, then line 7 clean
    void'(env.plan_trigger(w[6], 1'b0, SkipWith));
    env.trig.width_of[env.stim.trig_index.size()-1] = 5;
    void'(env.plan_trigger(w[7], 1'b1));
    env.evaluate();
    expected = '{Skipped, Skipped, Skipped, Skipped, 0, 0, Skipped, 0};
    expect_flags("skip_normal", expected);
    foreach (env.lines[j])
    if (!env.lines[j].check_data) nbf_log::error($sformatf("skip_normal: line %0d not compared", j));
    env.run(1'b0);
    check_statistics("skip_normal");
    if (!env.model_only && !env.apb.vif.irq) nbf_log::error("skip_normal: irq_o low with LINE_DAMAGED");
    env.finish();
  endtask

  // A qualified trigger that cuts a line mid-output, one that empties a line behind a queued
  // line (the empty run takes its TX_SKIPPED and shares it), one that empties a line with
  // nothing queued before it, and a qualified line emptied with nothing before it
  task skip_cut();
    int len = 800;
    int a;
    int b;
    int c;
    int d;
    int e;
    int g;
    int h;
    int i;
    int j;
    int k;
    bit [15:0] expected[$];
    nbf_frame f;
    if (!require(16, 2)) return;
    f = new_frame(1, 1'b0, 0, 16, len);
    for (int n = 0; n < 11; n++) f.tables.push_back(random_table(f, 10));
    env.mem.latency = 24;
    env.model.exact_flags = Cut;

    a = first_trigger(f.tables[0]);
    b = a + 600;  // cuts line 0 after 96 outputs
    c = b + 5;  // empties line 1, which joins the empty run of line 0
    d = c + 3;  // empties line 2, which joins the same run
    e = d + len + Gap + 40;
    g = e + 300;  // cuts line 4 before its swap
    h = g + len + Lag + 60;  // line 5 has left the queue
    i = h + 2;  // empties line 6, which keeps an entry of its own
    j = i + len + Lag + 60;
    k = j + 3;  // empties line 8, which keeps an entry of its own
    setup(f, k + Lag + len + 700);
    env.stim.fill_noise(rng, 6000);

    void'(env.plan_trigger(a, 1'b0));
    void'(env.plan_trigger(b, 1'b1, SkipWith));
    void'(env.plan_trigger(c, 1'b0));
    void'(env.plan_trigger(d, 1'b1, SkipOther));
    void'(env.plan_trigger(e, 1'b0));
    void'(env.plan_trigger(g, 1'b0, SkipWith));
    void'(env.plan_trigger(h, 1'b1));
    void'(env.plan_trigger(i, 1'b0, SkipWith));
    void'(env.plan_trigger(j, 1'b0, SkipWith));
    void'(env.plan_trigger(k, 1'b1));
    env.evaluate();

    // Lines 1 and 2 share the empty run of line 0, which holds a qualified line, so both report
    // TX_SKIPPED. The model leaves it open for line 2, and here the run is known.
    if (!env.lines[2].dont_care[FlagTxSkipped])
      nbf_log::error("skip_cut: the model pins TX_SKIPPED of line 2");
    env.lines[2].exp_flags[FlagTxSkipped] = 1'b1;
    env.lines[2].dont_care[FlagTxSkipped] = 1'b0;
    expected = '{
        Cut,
        Skipped | Emptied,
        Skipped | Emptied,
        Skipped,
        Cut,
        Skipped,
        Emptied,
        Skipped,
        Skipped | Emptied,
        0
    };
    expect_flags("skip_cut", expected);
    if (env.lines[0].len_eff != b - a - Gap || env.lines[4].len_eff != g - e - Gap)
      nbf_log::error("skip_cut: cut lengths");
    foreach (env.lines[n])
    if (env.lines[n].valid && !env.lines[n].check_data)
      nbf_log::error($sformatf("skip_cut: line %0d not compared", n));
    env.run(1'b0);
    check_statistics("skip_cut");
    env.finish();
  endtask

  // Qualified triggers that are ignored give nothing: before the first commit, while ENABLE is
  // clear, while the lock settles after it is set, and after a STOP. The line numbers and the
  // counters carry on as if they never came.
  task skip_ignored();
    int len = 300;
    int c;
    int t0;
    int dis;
    int en;
    int t1;
    int stop;
    int c2;
    int t2;
    int t3;
    bit [15:0] expected[$];
    nbf_frame f;
    nbf_frame f2;
    if (!require(16, 2)) return;
    f = new_frame(1, 1'b0, 0, 16, len);
    for (int k = 0; k < 3; k++) f.tables.push_back(random_table(f, 12));
    f2 = new_frame(1, 1'b0, 0, 16, len);
    for (int k = 0; k < 2; k++) f2.tables.push_back(random_table(f2, 12));
    env.mem.latency = 24;

    c = 100;
    t0 = c + first_trigger(f.tables[0]);
    dis = t0 + Lag + len + 150;
    en = dis + 150;
    t1 = en + 60;
    stop = t1 + Lag + len + 100;
    c2 = stop + 60;
    t2 = c2 + first_trigger(f2.tables[0]);
    t3 = t2 + len + Gap + 40;
    setup(f, t3 + Lag + len + 700, 1'b0);
    env.place_frame(f2);
    env.stim.fill_noise(rng, 6000);

    // No frame yet: pulsed, not counted
    env.stim.add_trigger(40, 1'b0, SkipWith);
    env.plan_frame_commit(c, f);
    void'(env.plan_trigger(t0));
    env.plan_skip_pulse(t0 + 200, 1'b1);

    // ENABLE clear, then the lock after the set
    env.plan_disable(dis);
    expect_ignored(env.plan_trigger(dis + 3, 1'b0, SkipWith), "skip_ignored");
    expect_ignored(env.plan_trigger(dis + 80, 1'b1, SkipOther), "skip_ignored");
    env.plan_enable(en);
    expect_ignored(env.plan_trigger(en + 4, 1'b0, SkipWith), "skip_ignored");
    void'(env.plan_trigger(t1, 1'b1));

    // STOP, then a commit of a new frame
    env.plan_write(stop, RegCtrl, 32'h5);
    env.stim.add_trigger(stop + 20, 1'b1, SkipWith);
    env.stim.add_trigger(stop + 40, 1'b0, SkipOther);
    env.plan_frame_commit(c2, f2);
    void'(env.plan_trigger(t2, 1'b0, SkipWith));
    void'(env.plan_trigger(t3, 1'b0));
    env.evaluate();
    expected = '{0, 0, Skipped, 0};
    expect_flags("skip_ignored", expected);
    if (env.lines[1].table_index != 1 || env.lines[2].table_index != 0)
      nbf_log::error("skip_ignored: planned table indices");
    run_enables();
    check_statistics("skip_ignored");
    if (!env.model_only) expect_value(RegCurrent, 32'd4, 32'hFFFF, "skip_ignored: CURRENT");
    env.finish();
  endtask

  // Watchdog retirements between qualified lines: the retired lines join the runs of qualified
  // lines and never carry TX_SKIPPED, a qualified trigger after them cuts the line before, and a
  // qualified line emptied behind a retired run goes out as the second record of a split entry
  task skip_watchdog();
    int len = 1000;
    int period = 400;
    int t0;
    int t3;
    int t5;
    int t6;
    bit [15:0] expected[$];
    nbf_frame f;
    if (!require(16, 2)) return;
    f = new_frame(1, 1'b0, 0, 16, len);
    for (int k = 0; k < 8; k++) f.tables.push_back(random_table(f, 10));
    env.watchdog = period;
    env.model.exact_flags = Cut;
    t0 = 40;
    t3 = t0 + 2 * period + 100;
    t5 = t3 + period + 100;
    t6 = t5 + 3;
    setup(f, t6 + Lag + len + 900, 1'b0);
    env.stim.fill_noise(rng, 6000);
    env.plan_frame_commit(20, f);

    void'(env.plan_trigger(t0, 1'b0, SkipWith));
    void'(env.plan_retire(t0 + period));
    void'(env.plan_retire(t0 + 2 * period));
    void'(env.plan_trigger(t3, 1'b1, SkipWith));
    void'(env.plan_retire(t3 + period));
    void'(env.plan_trigger(t5, 1'b0, SkipOther));
    void'(env.plan_trigger(t6, 1'b1));
    env.plan_write(t6 + 100, RegCtrl, 32'h5);
    env.evaluate();
    expected = '{Skipped | Cut, Missing, Missing, Skipped | Cut, Missing, Skipped | Emptied, 0};
    expect_flags("skip_watchdog", expected);
    env.run(1'b0);
    check_statistics("skip_watchdog");
    env.finish();
  endtask

  // A stream of short, cut, emptied and whole lines with the qualifier on random triggers,
  // under random backpressure and a stall that merges end-of-line records
  task skip_stream();
    int len = 300;
    int count = 50;
    int spacing[$];
    nbf_skip_e skip[$];
    int w0 = 40;
    int skipped = 0;
    int stall_from;
    int stall_to;
    nbf_frame f;
    if (!require(16, 2)) return;
    f = new_frame(1, 1'b0, 0, 16, len);
    env.sink.mode = ReadyRandom;
    env.sink.ready_percent = 85;
    env.model.exact_flags = 16'((1 << FlagAborted) | (1 << FlagChannelSat));

    // Spacing to the next trigger: one that empties the line, one that cuts it with time left
    // for the next table, or one after the whole line
    for (int k = 0; k < count; k++) begin
      int kind = rng.range(0, 9);
      if (kind < 3) spacing.push_back(rng.range(1, 15));
      else if (kind < 5) spacing.push_back(rng.range(200, len + Gap - 1));
      else spacing.push_back(rng.range(len + Gap, len + Gap + 200));
      skip.push_back(rng.chance(40) ? (rng.chance(70) ? SkipWith : SkipOther) : SkipNone);
    end
    for (int k = 0; k <= count; k++) f.tables.push_back(random_table(f, rng.range(0, 10)));
    f.stride = 32'h800;
    env.mem.latency = 24;
    setup(f, 40 + (len + Gap + 200) * count + 1500);
    env.stim.fill_noise(rng, 6000);

    begin
      bit phase = 1'b0;
      for (int k = 0; k < count; k++) begin
        void'(env.plan_trigger(w0, phase, skip[k]));
        if (skip[k] != SkipNone) skipped++;
        phase = spacing[k] == 1 ? phase | rng.range(0, 1) : rng.range(0, 1);
        w0 += spacing[k];
      end
    end

    // A stall across about ten line ends in the second half
    stall_from = env.lines[count/2].w0 + Lag;
    stall_to = env.lines[count/2+10].w0 + Lag + 100;
    env.sink.window_first.push_back(stall_from);
    env.sink.window_last.push_back(stall_to);
    env.sink.window_percent.push_back(0);
    env.evaluate();
    void'(soak_exposure());
    begin
      int empty = 0;
      int cut = 0;
      int whole = 0;
      int run_mixed = 0;
      foreach (env.lines[j]) begin
        if (env.lines[j].exp_flags[FlagEmpty]) empty++;
        else if (env.lines[j].exp_flags[FlagAborted]) cut++;
        else whole++;
        if (env.lines[j].dont_care[FlagTxSkipped]) run_mixed++;
      end
      nbf_log::info($sformatf(
                    "skip_stream: %0d lines, %0d qualified, %0d empty, %0d cut, %0d whole, %0d in mixed empty runs",
                    env.lines.size(),
                    skipped,
                    empty,
                    cut,
                    whole,
                    run_mixed
                    ));
      if (empty == 0 || cut == 0 || whole == 0 || skipped == 0)
        nbf_log::error("skip_stream: the plan misses a kind of line");
    end
    env.run(1'b0);
    if (!env.model_only) begin
      env.sb.check_merged();
      check_statistics("skip_stream");
    end
    env.finish();
  endtask

endclass
