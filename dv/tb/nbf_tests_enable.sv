// CTRL.ENABLE cleared and set again around lines, fetches and watchdog retirements
class nbf_tests_enable extends nbf_tests_fetch;

  // Per planned ENABLE write: the cycle it landed (in ADC driver cycles), read bursts still
  // outstanding then, and the cycle the ingest unlocked after a clear (-1 if it never did)
  longint landed[$];
  int inflight_at[$];
  longint unlocked_at[int];
  int quiet_from;
  bit enables_done;

  function new(nbf_env env);
    super.new(env);
  endfunction

  virtual task run_extra(string name, output bit found);
    found = 1'b1;
    case (name)
      "enable_midline": enable_midline();
      "enable_at_trigger": enable_at_trigger();
      "enable_fetch": enable_fetch();
      "enable_watchdog": enable_watchdog();
      default: super.run_extra(name, found);
    endcase
  endtask

  // Helpers
  function int stream_beats();
    return env.sb.data_beats + env.sb.eol_beats;
  endfunction

  function bit [6:0] irq_of(bit [63:0] word);
    bit [15:0] flags = word[47:32];
    bit [ 6:0] bits = 7'h01;
    bits[1] = flags != 0;
    bits[2] = |flags[2:0];
    bits[3] = flags[FlagMissingTrigger];
    bits[4] = flags[FlagTruncated];
    return bits;
  endfunction

  function void expect_ignored(nbf_line ln, string test);
    if (ln != null)
      nbf_log::error($sformatf(
                     "%s: trigger at %0d planned as counted, meant to be ignored", test, ln.w0));
  endfunction

  // The CTRL write of a planned ENABLE change. Its access phase completes on the third or fourth
  // edge after the start of the planned period, and the plan's trigger margins rely on that.
  task write_enable(int k);
    nbf_enable_t ev = env.enables[k];
    longint start;
    longint late;
    longint began;
    env.adc.wait_index(ev.index);
    start = env.adc.base + 2 * longint'(ev.index);
    late = env.adc.cycle - start;
    began = now();
    env.enabled = ev.enable;
    env.write_ctrl();
    landed.push_back(start + late + (now() - began));
    inflight_at.push_back(env.mem.inflight.size());
    if (late + now() - began > 4)
      nbf_log::error($sformatf(
                     "ENABLE write planned at index %0d landed %0d cycles into the period, after the margin of the plan",
                     ev.index,
                     late + now() - began
                     ));
  endtask

  // Clear ENABLE, follow the drain to the unlock and check what the block reports after it
  task clear_enable(int k);
    nbf_enable_t ev = env.enables[k];
    int count = ev.lines_before;
    int busy_until = -1;
    longint irq_clear;
    longint offset;
    longint stalls;
    longint limit;
    longint after;
    bit [31:0] status;
    bit [31:0] value;
    bit [6:0] must = '0;
    bit [6:0] may = '0;
    bit idle_reported = 1'b0;

    for (int j = 0; j < count; j++)
      if (env.lines[j].valid && env.lines[j].window_end - 2 > busy_until)
        busy_until = env.lines[j].window_end - 2;

    // The end-of-line monitor counts cycles of its own
    write_enable(k);
    offset = now() - env.adc.cycle;
    env.apb.write(RegIrqStatus, 32'h7F);
    irq_clear = now();

    // The ingest stays locked until every line has ended and every beat has left
    stalls = env.sink.stalls;
    unlocked_at[k] = -1;
    status = '0;
    forever begin
      bit [31:0] previous = status;
      env.apb.read(RegStatus, status);
      if (status[4:0] != previous[4:0])
        nbf_log::info($sformatf("STATUS 0x%02h at index %0d", status[4:0], env.adc.index()));
      if (!status[0]) break;
      if (env.adc.index() < busy_until && !status[2] && !idle_reported) begin
        idle_reported = 1'b1;
        nbf_log::error($sformatf(
                       "STATUS.BUSY low at index %0d while a line computes until %0d",
                       env.adc.index(),
                       busy_until + 2
                       ));
      end
      limit = env.adc.base + 2 * longint'(ev.drain_deadline + ev.slack) + env.sink.stalls - stalls;
      if (env.adc.cycle > limit) begin
        nbf_log::error($sformatf(
                       "ENABLE cleared at index %0d: still locked at index %0d with %0d of %0d end-of-line beats out",
                       ev.index,
                       env.adc.index(),
                       env.sb.eol_beats,
                       count
                       ));
        break;
      end
    end
    if (!status[0]) unlocked_at[k] = env.adc.cycle;
    quiet_from = stream_beats();

    if (!status[0]) begin
      if (env.sb.eol_beats < count)
        nbf_log::error($sformatf(
                       "ingest unlocked at index %0d with %0d of %0d end-of-line beats out",
                       env.adc.index(),
                       env.sb.eol_beats,
                       count
                       ));
      after = landed[k];
      if (count > 0 && eol_cycle.size() >= count && eol_cycle[count-1] - offset > after)
        after = eol_cycle[count-1] - offset;
      nbf_log::info($sformatf(
                    "ENABLE cleared at index %0d (landed %0d cycles into the period, cycle %0d), %0d lines, last end-of-line at cycle %0d, unlocked at cycle %0d",
                    ev.index,
                    landed[k] - env.adc.base - 2 * longint'(ev.index),
                    landed[k],
                    count,
                    after,
                    unlocked_at[k]
                    ));
      if (unlocked_at[k] > after + 2 * longint'(ev.slack))
        nbf_log::error($sformatf(
                       "ingest unlocked %0d cycles after the clear or the last end-of-line beat, bound %0d",
                       unlocked_at[k] - after,
                       2 * ev.slack
                       ));
    end
    if (env.sb.eol_beats > count)
      nbf_log::error($sformatf(
                     "%0d end-of-line beats by the unlock, only %0d lines were triggered or retired before the clear",
                     env.sb.eol_beats,
                     count
                     ));

    // Status, records and counters after the drain
    expect_value(RegStatus, 32'h0, 32'h5, "STATUS.LOCKED and BUSY after the drain");
    expect_value(RegCurrent, 32'(count), 32'hFFFF, "CURRENT next line after the drain");
    expect_value(RegCntBase, 32'(count), '1, "CNT_LINES after the drain");
    if (count > 0 && eol_word.size() >= count) begin
      expect_value(RegLastStatus, {eol_word[count-1][47:32], eol_word[count-1][15:0]}, '1,
                   "LAST_STATUS after the drain");
      expect_value(RegLastInfo, 32'(eol_word[count-1][30:16]), 32'h7FFF,
                   "LAST_INFO after the drain");
    end

    // Interrupt bits of the end-of-line beats since IRQ_STATUS was cleared. A beat within a
    // few cycles of the clear may or may not leave its bits.
    foreach (eol_cycle[j]) begin
      if (eol_cycle[j] > irq_clear + 1) must |= irq_of(eol_word[j]);
      else if (eol_cycle[j] >= irq_clear - 3) may |= irq_of(eol_word[j]);
    end
    env.apb.read(RegIrqStatus, value);
    if ((value[6:0] & must) != must || (value[6:0] & ~(must | may)) != 0)
      nbf_log::error($sformatf(
                     "IRQ_STATUS 0x%02h after the drain, expected 0x%02h (may also hold 0x%02h)",
                     value[6:0],
                     must,
                     may
                     ));
    expect_irq_pin("after the drain");
    env.apb.write(RegIrqStatus, 32'h7F);
  endtask

  // Nothing may come out while ENABLE is clear, and setting it again starts a new lock
  task set_enable(int k);
    nbf_enable_t ev = env.enables[k];
    bit [31:0] status;
    env.adc.wait_index(ev.index - 12);
    expect_value(RegStatus, 32'h0, 32'h5, "STATUS before ENABLE is set again");
    expect_value(RegCurrent, 32'(ev.lines_before), 32'hFFFF, "CURRENT while ENABLE is clear");
    expect_value(RegIrqStatus, 32'h0, 32'h7F, "IRQ_STATUS while ENABLE is clear");
    if (env.apb_vif.irq !== 1'b0) nbf_log::error("irq_o high while ENABLE is clear");
    if (stream_beats() != quiet_from)
      nbf_log::error(
          $sformatf(
          "%0d stream beats after the drain while ENABLE was clear", stream_beats() - quiet_from));

    write_enable(k);
    env.apb.read(RegStatus, status);
    if (status[0]) nbf_log::error("STATUS.LOCKED set right after ENABLE, before a new lock");
    while (!status[0] && env.adc.index() < ev.index + nbf_env::RelockSettle)
      env.apb.read(RegStatus, status);
    if (!status[0])
      nbf_log::error($sformatf(
                     "no new lock within %0d periods of setting ENABLE at index %0d",
                     nbf_env::RelockSettle,
                     ev.index
                     ));
  endtask

  task follow_enables();
    fork
      watch_eol();
    join_none
    foreach (env.enables[k]) begin
      if (env.enables[k].enable) set_enable(k);
      else clear_enable(k);
    end
    enables_done = 1'b1;
  endtask

  // Play the plan with its ENABLE writes
  task run_enables();
    int cycles = 0;
    fork
      follow_enables();
    join_none
    env.run(1'b0);
    while (!enables_done && cycles < 100_000) begin
      @(env.ctl.cb);
      cycles++;
    end
    if (!enables_done) nbf_log::error("ENABLE writes and their checks did not finish");
  endtask

  // Cleared while line 1 computes, with its last beats held in the output FIFO by a stall
  // that outlasts the line. Triggers after the clear would cut line 1 if they counted.
  task enable_midline();
    int len = 600;
    int len2 = 400;
    int t0;
    int t1;
    int d;
    int stall_first;
    int stall_last;
    int e;
    int c;
    int u0;
    int u1;
    nbf_frame f;
    nbf_frame f2;
    if (!require(16, 2)) return;
    f = new_frame(NBEAM == 4 ? 2 : 1, 1'b0, 0, NCH, len);
    for (int k = 0; k < 3; k++) f.tables.push_back(random_table(f, 16));
    f2 = new_frame(NBEAM == 4 ? 2 : 1, 1'b0, 0, NCH, len2);
    for (int k = 0; k < 2; k++) f2.tables.push_back(random_table(f2, 12));

    t0 = first_trigger(f.tables[0]);
    t1 = t0 + len + Gap + 60;
    d = t1 + Lag + 300;
    stall_first = t1 + Lag + len - 16;
    stall_last = stall_first + 400;
    e = stall_last + 200;
    c = e + 40;
    u0 = c + first_trigger(f2.tables[0]);
    u1 = u0 + len2 + Gap + 60;
    setup(f, u1 + Lag + len2 + 700);
    env.place_frame(f2);
    env.stim.fill_noise(rng, 6000);
    env.apb.write(RegIrqEnable, 32'h1F);

    void'(env.plan_trigger(t0));
    void'(env.plan_trigger(t1, 1'b1));
    env.plan_disable(d);
    expect_ignored(env.plan_trigger(d + 3), "enable_midline");
    expect_ignored(env.plan_trigger(d + 40, 1'b1), "enable_midline");
    env.sink.stall_first = stall_first;
    env.sink.stall_last  = stall_last;
    expect_ignored(env.plan_trigger(stall_last + 100), "enable_midline");
    env.plan_enable(e);
    expect_ignored(env.plan_trigger(e + 4), "enable_midline");
    env.plan_frame_commit(c, f2);
    void'(env.plan_trigger(u0));
    void'(env.plan_trigger(u1, 1'b1));
    env.evaluate();
    env.expect_clean();
    if (env.lines.size() != 4 || env.lines[1].len_eff != len)
      nbf_log::error("enable_midline: planned lines");
    run_enables();
    env.finish();
  endtask

  // Cleared one period after a trigger that cuts line 0, so line 1 runs whole and its table is
  // fetched after the clear. Then a clear between lines, with nothing in flight.
  task enable_at_trigger();
    int len = 500;
    int len2 = 300;
    int len3 = 256;
    int t0;
    int t1;
    int d;
    int e;
    int c;
    int u0;
    int d2;
    int e2;
    int c2;
    int u1;
    int u2;
    bit [15:0] expected[$];
    nbf_frame f;
    nbf_frame f2;
    nbf_frame f3;
    if (!require(16, 2)) return;
    f = new_frame(1, 1'b0, 0, 16, len);
    for (int k = 0; k < 3; k++) f.tables.push_back(random_table(f, 16));
    f2 = new_frame(1, 1'b0, 0, 16, len2);
    for (int k = 0; k < 2; k++) f2.tables.push_back(random_table(f2, 12));
    f3 = new_frame(1, 1'b0, 0, 16, len3);
    for (int k = 0; k < 2; k++) f3.tables.push_back(random_table(f3, 12));
    env.sink.mode = ReadyRandom;

    t0 = first_trigger(f.tables[0]);
    t1 = t0 + 300;
    d = t1 + 1;
    e = t1 + Lag + len + 150;
    c = e + 40;
    u0 = c + first_trigger(f2.tables[0]);
    d2 = u0 + Lag + len2 + 100;
    e2 = d2 + 150;
    c2 = e2 + 40;
    u1 = c2 + first_trigger(f3.tables[0]);
    u2 = u1 + len3 + Gap + 40;
    setup(f, u2 + Lag + len3 + 700);
    env.place_frame(f2);
    env.place_frame(f3);
    env.stim.fill_noise(rng, 6000);
    env.apb.write(RegIrqEnable, 32'h1F);

    // Line 0 cut by line 1, whose trigger comes in the period before the clear. A counted
    // trigger at d + 3 would empty line 1.
    void'(env.plan_trigger(t0));
    void'(env.plan_trigger(t1, 1'b1));
    env.plan_disable(d);
    expect_ignored(env.plan_trigger(d + 3), "enable_at_trigger");
    expect_ignored(env.plan_trigger(e - 50), "enable_at_trigger");
    env.plan_enable(e);
    env.plan_frame_commit(c, f2);
    void'(env.plan_trigger(u0));

    // Between lines
    env.plan_disable(d2);
    expect_ignored(env.plan_trigger(d2 + 30), "enable_at_trigger");
    env.plan_enable(e2);
    env.plan_frame_commit(c2, f3);
    void'(env.plan_trigger(u1));
    void'(env.plan_trigger(u2, 1'b1));
    env.evaluate();
    expected = '{16'(1 << FlagAborted), 0, 0, 0, 0};
    check_plan("enable_at_trigger", expected);
    check_cut_lines();
    if (env.lines.size() != 5 || env.lines[1].len_eff != len)
      nbf_log::error("enable_at_trigger: planned lines");
    run_enables();

    // Line 1's table was requested after the clear, at line 0's swap
    if (!env.model_only) begin
      bit [31:0] addr = table_addr(f, 1);
      if (!env.mem.ar_at.exists(addr) || env.mem.ar_at[addr] < landed[0])
        nbf_log::error("enable_at_trigger: line 1's table was not fetched after the clear");
    end
    env.finish();
  endtask

  // Cleared while line 1's large table is still arriving, then while the table of an
  // untriggered line is fetched after a commit
  task enable_fetch();
    int len = 300;
    int len2 = 256;
    int t0;
    int t1;
    int d;
    int e;
    int c;
    int d2;
    int e2;
    int c2;
    int u0;
    int u1;
    int large_periods;
    bit [31:0] last_word;
    nbf_frame f;
    nbf_frame f2;
    if (!require(16, 2)) return;
    f = new_frame(1, 1'b0, 0, 16, len);
    f.tables.push_back(random_table(f, 8));
    f.tables.push_back(random_table(f, 260));
    f.tables.push_back(random_table(f, 8));
    f2 = new_frame(1, 1'b0, 0, 16, len2);
    f2.tables.push_back(random_table(f2, 260));
    f2.tables.push_back(random_table(f2, 8));
    env.mem.latency = 64;
    large_periods = fetch_periods(f2.tables[0]);

    // Table 1's fetch starts at line 0's swap and takes about 730 periods, so at line 1's
    // trigger about 700 words are left, under the 976 that would cancel it
    t0 = first_trigger(f.tables[0]);
    t1 = t0 + 800;
    d = t1 + 20;
    e = t1 + Lag + len + 150;
    c = e + 40;
    d2 = c + 100;
    e2 = d2 + large_periods + 200;
    c2 = e2 + 40;
    u0 = c2 + first_trigger(f2.tables[0]);
    u1 = u0 + len2 + Gap + 40;
    setup(f, u1 + Lag + len2 + 700);
    env.place_frame(f2);
    env.stim.fill_noise(rng, 6000);
    env.apb.write(RegIrqEnable, 32'h1F);

    void'(env.plan_trigger(t0));
    void'(env.plan_trigger(t1));
    env.plan_disable(d);
    expect_ignored(env.plan_trigger(d + 60), "enable_fetch");
    env.plan_enable(e);

    // The specification does not say whether the clear waits for a fetch of an untriggered
    // line, so the unlock may take until that fetch ends
    env.plan_frame_commit(c, f2);
    env.plan_disable(d2, large_periods + 64);
    expect_ignored(env.plan_trigger(d2 + 40), "enable_fetch");
    env.plan_enable(e2);
    env.plan_frame_commit(c2, f2);
    void'(env.plan_trigger(u0));
    void'(env.plan_trigger(u1, 1'b1));
    env.evaluate();
    env.expect_clean();
    if (env.lines.size() != 4 || env.lines[2].table_addr != table_addr(f2, 0))
      nbf_log::error("enable_fetch: planned lines");
    run_enables();

    // Both clears found a fetch under way
    if (!env.model_only) begin
      last_word = table_addr(f, 1) + 32'(8 * (f.tables[1].word_count() - 1));
      if (!env.mem.delivered_at.exists(last_word) || env.mem.delivered_at[last_word] < landed[0])
        nbf_log::error("enable_fetch: line 1's table was complete before the clear");
      if (inflight_at[0] == 0 || inflight_at[2] == 0)
        nbf_log::error($sformatf(
                       "enable_fetch: %0d and %0d bursts outstanding at the clears, both must be under way",
                       inflight_at[0],
                       inflight_at[2]
                       ));
    end
    env.finish();
  endtask

  // WATCHDOG of 50 periods with no trigger after line 0: cleared while line 0 computes with
  // retirements queued behind it, then while only retirements run. The watchdog must stop with
  // ENABLE, or line control never empties and the ingest never unlocks.
  task enable_watchdog();
    int period = 50;
    int len = 700;
    int len2 = 300;
    int t0 = 40;
    int d;
    int e;
    int c;
    int d2;
    int e2;
    int c2;
    int u0;
    int u1;
    bit [15:0] expected[$];
    nbf_frame f;
    nbf_frame f2;
    if (!require(16, 2)) return;
    f = new_frame(1, 1'b0, 0, 16, len);
    for (int k = 0; k < 4; k++) f.tables.push_back(random_table(f, 8));
    f2 = new_frame(1, 1'b0, 0, 16, len2);
    for (int k = 0; k < 2; k++) f2.tables.push_back(random_table(f2, 8));
    env.watchdog = period;

    d = t0 + 11 * period + period / 2;
    e = t0 + Lag + len + 200;
    c = e + 40;
    d2 = c + 9 + 3 * period + period / 2;
    e2 = d2 + 150;
    c2 = e2 + 40;
    u0 = c2 + first_trigger(f2.tables[0]);
    u1 = u0 + len2 + Gap + 60;
    setup(f, u1 + Lag + len2 + 700, 1'b0);
    env.place_frame(f2);
    env.stim.fill_noise(rng, 6000);
    env.apb.write(RegIrqEnable, 32'h1F);
    env.plan_frame_commit(20, f);

    // Retirements every period after line 0's trigger, the clear halfway to the twelfth
    void'(env.plan_trigger(t0));
    for (int k = 1; k <= 11; k++) void'(env.plan_retire(t0 + k * period));
    env.plan_disable(d);
    expect_ignored(env.plan_trigger(d + 100), "enable_watchdog");

    // Retirements only. The commit's CTRL write is the sixth of its writes and lands about nine
    // periods after c, and WATCHDOG is armed after it, so the count runs from the commit.
    env.plan_write(e - 40, RegWatchdog, 32'd0);
    env.plan_enable(e);
    env.plan_frame_commit(c, f);
    env.plan_write(c + 12, RegWatchdog, 32'(period));
    // Each retirement starts the next table's fetch, which may still run at the clear
    for (int k = 1; k <= 3; k++) void'(env.plan_retire(c + 9 + k * period));
    env.plan_disable(d2, fetch_periods(f.tables[0]) + 64);
    expect_ignored(env.plan_trigger(d2 + 30), "enable_watchdog");

    // Clean lines with the watchdog off
    env.plan_write(e2 - 40, RegWatchdog, 32'd0);
    env.plan_enable(e2);
    env.plan_frame_commit(c2, f2);
    void'(env.plan_trigger(u0));
    void'(env.plan_trigger(u1, 1'b1));
    env.evaluate();
    expected.push_back(0);
    for (int k = 0; k < 14; k++) expected.push_back(16'(1 << FlagMissingTrigger));
    expected.push_back(0);
    expected.push_back(0);
    check_plan("enable_watchdog", expected);
    if (env.lines.size() != 17 || env.lines[0].len_eff != len || env.lines[0].window_end <= d)
      nbf_log::error("enable_watchdog: planned lines");
    run_enables();
    env.finish();
  endtask

endclass
