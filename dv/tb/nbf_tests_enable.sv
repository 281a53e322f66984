// CTRL.ENABLE cleared and set again around lines, fetches and watchdog retirements
class nbf_tests_enable extends nbf_tests_fetch;

  // Per planned ENABLE write: the cycle it landed (in ADC driver cycles), read bursts still
  // outstanding then, and the cycle the ingest unlocked after a clear (-1 if it never did).
  // After a set, the cycle of the first STATUS read with LOCKED.
  longint landed[$];
  int inflight_at[$];
  longint unlocked_at[int];
  longint locked_at[int];
  int quiet_from;
  bit enables_done;
  // BUSY must follow FETCH_BUSY once every line before a clear is out
  bit check_busy_drain;

  // Offset of a retirement from the new lock, in cycles, that the polls cannot resolve: one
  // read each for LOCKED and CURRENT, and a period either way for the lock's sample phase
  localparam int RetireTolerance = 6;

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
      "enable_resume": enable_resume();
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
    bit busy_reported = 1'b0;
    longint fetch_seen = -1;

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

      // With every end-of-line beat out, no line is in flight and no record waits, so only a
      // table fetch may hold the lock and BUSY. BUSY gets the unlock's 64 periods to drop after
      // the last end-of-line beat and the end of the fetch.
      if (status[3]) fetch_seen = now();
      if (status[3] && !status[2] && !busy_reported) begin
        busy_reported = 1'b1;
        nbf_log::error($sformatf("STATUS.FETCH_BUSY without BUSY at index %0d", env.adc.index()));
      end
      if (check_busy_drain && status[2] && !status[3] && !busy_reported
          && env.sb.eol_beats >= count) begin
        longint lines_out = landed[k] + offset;
        if (count > 0 && eol_cycle.size() >= count && eol_cycle[count-1] > lines_out)
          lines_out = eol_cycle[count-1];
        if (fetch_seen > lines_out) lines_out = fetch_seen;
        if (now() > lines_out + 2 * 64) begin
          busy_reported = 1'b1;
          nbf_log::error($sformatf(
                         "STATUS.BUSY high without a fetch at index %0d, %0d cycles after the clear and the last of %0d end-of-line beats",
                         env.adc.index(),
                         now() - lines_out,
                         count
                         ));
        end
      end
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
    if (!status[0] && env.mem.inflight.size() != 0)
      nbf_log::error($sformatf(
                     "ingest unlocked at index %0d with %0d table bursts outstanding",
                     env.adc.index(),
                     env.mem.inflight.size()
                     ));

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

    // Status, records and counters after the drain. The frame stays active.
    expect_value(RegStatus, 32'(ev.frame_active) << 1, 32'hF,
                 "STATUS.LOCKED, FRAME_ACTIVE, BUSY and FETCH_BUSY after the drain");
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

  // Extra STATUS reads while the new lock settles, the last one's value returned
  virtual task lock_reads(int k, inout bit [31:0] status);
  endtask

  // Nothing may come out while ENABLE is clear, and setting it again starts a new lock
  task set_enable(int k);
    nbf_enable_t ev = env.enables[k];
    bit [31:0] status;
    env.adc.wait_index(ev.index - 12);
    expect_value(RegStatus, 32'(ev.frame_active) << 1, 32'hF, "STATUS before ENABLE is set again");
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
    lock_reads(k, status);
    while (!status[0] && env.adc.index() < ev.index + nbf_env::RelockSettle)
      env.apb.read(RegStatus, status);
    if (!status[0])
      nbf_log::error($sformatf(
                     "no new lock within %0d periods of setting ENABLE at index %0d",
                     nbf_env::RelockSettle,
                     ev.index
                     ));
    else if (status[1] != ev.frame_active)
      nbf_log::error($sformatf("STATUS.FRAME_ACTIVE %0d after the new lock", status[1]));
    locked_at[k] = env.adc.cycle;
    if (status[0] && ev.retire_count > 0) watch_retirements(k);
  endtask

  // CURRENT steps at each retirement. The first must come WATCHDOG periods after the new lock
  // and each further one WATCHDOG periods after the one before.
  task watch_retirements(int k);
    nbf_enable_t ev = env.enables[k];
    int line_no = ev.lines_before;
    longint limit = locked_at[k] + 2 * longint'(ev.retire_count * ev.retire_period + 40);
    longint from = locked_at[k];
    longint seen[$];
    bit [31:0] value;
    while (seen.size() < ev.retire_count && env.adc.cycle < limit) begin
      env.apb.read(RegCurrent, value);
      if (int'(value[15:0]) == line_no) continue;
      if (int'(value[15:0]) != line_no + 1)
        nbf_log::error($sformatf(
                       "CURRENT stepped from %0d to %0d after the new lock", line_no, value[15:0]));
      seen.push_back(env.adc.cycle);
      line_no = int'(value[15:0]);
    end
    foreach (seen[j]) begin
      longint offset = seen[j] - from;
      string  after = j == 0 ? "lock" : "retirement before";
      nbf_log::info($sformatf(
                    "retirement %0d after ENABLE at index %0d: %0d cycles after the %s, WATCHDOG %0d",
                    j,
                    ev.index,
                    offset,
                    after,
                    ev.retire_period
                    ));
      if (offset < 2 * ev.retire_period - RetireTolerance
          || offset > 2 * ev.retire_period + RetireTolerance)
        nbf_log::error($sformatf(
                       "retirement %0d after ENABLE at index %0d came %0d cycles after the %s, expected %0d (within %0d)",
                       j,
                       ev.index,
                       offset,
                       after,
                       2 * ev.retire_period,
                       RetireTolerance
                       ));
      from = seen[j];
    end
    if (seen.size() < ev.retire_count)
      nbf_log::error($sformatf(
                     "%0d of %0d retirements seen in CURRENT by %0d cycles after the lock",
                     seen.size(),
                     ev.retire_count,
                     limit - locked_at[k]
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

    // The clear waits for the fetch of the untriggered line as well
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

  // BUSY with ENABLE set while only a table fetch runs, and after the last line of a test.
  // The fetch alone must hold BUSY.
  task busy_probes(int fetch_index, int count);
    bit [31:0] status;
    longint out;
    env.adc.wait_index(fetch_index);
    env.apb.read(RegStatus, status);
    nbf_log::info($sformatf("STATUS 0x%02h at index %0d", status[4:0], env.adc.index()));
    if (!status[3] || !status[2])
      nbf_log::error($sformatf(
                     "STATUS.BUSY and FETCH_BUSY not both high at index %0d during a fetch with no line in flight (STATUS 0x%02h)",
                     env.adc.index(),
                     status[4:0]
                     ));
    while (eol_cycle.size() < count) @(env.ctl.cb);
    out = eol_cycle[count-1];
    do env.apb.read(RegStatus, status); while (status[2] && now() < out + 2 * 64);
    nbf_log::info($sformatf(
                  "STATUS.BUSY low %0d cycles after the last end-of-line beat", now() - out));
    if (status[2])
      nbf_log::error("STATUS.BUSY still high 64 periods after the last end-of-line beat");
  endtask

  // ENABLE set again without a commit, so the frame carries on. Lines 0 and 1, a clear while
  // line 1 computes, then lines 2 and 3 on tables 2 and 3. WATCHDOG at 100 retires lines 4 to
  // 6 and the clear comes 75 periods into the next count, so a count kept over the clear would
  // retire line 7 only 25 periods after the new lock. Then WATCHDOG at 8 is written while
  // ENABLE is clear after line 10, whose trigger came one period before the clear, and line 11
  // must be retired 8 periods after the lock rather than held back to the trigger's GAP. At
  // the last clear the 1,204-word table 13 of the untriggered line 13 is still arriving.
  task enable_resume();
    int len = 300;
    int period = 100;
    int short_period = 8;
    int big = 13;
    int t0;
    int t1;
    int d1;
    int e1;
    int u0;
    int u1;
    int d2;
    int e2;
    int v0;
    int v1;
    int d3;
    int e3;
    int w;
    int d4;
    int e4;
    int x;
    int k_fetch;
    bit plant;
    bit [31:0] last_word;
    bit [15:0] expected[$];
    nbf_line ln;
    nbf_frame f;
    if (!require(16, 2)) return;
    plant = $test$plusargs("PLANT");
    f = new_frame(1, 1'b0, 0, 16, len);
    for (int k = 0; k < 16; k++) f.tables.push_back(random_table(f, k == big ? 260 : 8));
    env.mem.latency = 64;

    t0 = first_trigger(f.tables[0]);
    t1 = t0 + len + Gap + 60;
    d1 = t1 + Lag + 100;
    e1 = t1 + Lag + len + 200;
    u0 = e1 + 40;
    u1 = u0 + len + Gap + 40;
    d2 = u1 + 3 * period + 75;
    e2 = u1 + Lag + len + 200;
    v0 = e2 + 300;
    v1 = v0 + len + Gap + 40;
    d3 = v1 + 1;
    e3 = v1 + Lag + len + 200;
    w = e3 + 60;
    d4 = w + Lag + len + 100;
    e4 = w + 1500;
    x = e4 + 40;
    setup(f, x + Lag + len + 700);
    env.stim.fill_noise(rng, 6000);
    env.apb.write(RegIrqEnable, 32'h1F);

    // Clear mid-frame, set again with no commit
    void'(env.plan_trigger(t0));
    void'(env.plan_trigger(t1, 1'b1));
    env.plan_disable(d1);
    expect_ignored(env.plan_trigger(d1 + 3), "enable_resume");
    env.plan_enable(e1);
    expect_ignored(env.plan_trigger(e1 + 4), "enable_resume");
    ln = env.plan_trigger(u0);
    if (plant && ln != null) begin
      ln.table_index = 0;
      ln.table_addr  = table_addr(f, 0);
    end
    void'(env.plan_trigger(u1, 1'b1));

    // A count of 75 periods at the clear
    env.plan_write(u1 + 5, RegWatchdog, 32'(period));
    for (int k = 0; k < 3; k++) void'(env.plan_retire_due());
    env.plan_disable(d2);
    expect_ignored(env.plan_trigger(d2 + 30), "enable_resume");
    env.plan_enable(e2);
    for (int k = 0; k < 2; k++) void'(env.plan_retire_due());
    env.plan_write(e2 + Lag / 2, RegWatchdog, 32'd0);
    void'(env.plan_trigger(v0));
    void'(env.plan_trigger(v1, 1'b1));

    // A trigger one period before the clear, then WATCHDOG below GAP
    env.plan_disable(d3);
    expect_ignored(env.plan_trigger(d3 + 3), "enable_resume");
    env.plan_write(e3 - 40, RegWatchdog, 32'(short_period));
    env.plan_enable(e3);
    void'(env.plan_retire_due());
    env.plan_write(e3 + nbf_env::RelockAt + short_period + short_period / 2, RegWatchdog, 32'd0);
    void'(env.plan_trigger(w));

    // The large table of the untriggered line is fetched from line 12's swap
    k_fetch = env.enables.size();
    env.plan_disable(d4, fetch_periods(f.tables[big]) + 64);
    env.plan_enable(e4);
    void'(env.plan_trigger(x, 1'b1));
    env.evaluate();

    expected = '{0, 0, 0, 0};
    for (int k = 0; k < 5; k++) expected.push_back(16'(1 << FlagMissingTrigger));
    expected.push_back(0);
    expected.push_back(0);
    expected.push_back(16'(1 << FlagMissingTrigger));
    expected.push_back(0);
    expected.push_back(0);
    check_plan("enable_resume", expected);
    if (env.lines.size() != 14 || env.lines[13].table_index != big
        || env.lines[1].len_eff != len || env.lines[10].len_eff != len)
      nbf_log::error("enable_resume: planned lines");
    if (env.lines[7].w0 != e2 + nbf_env::RelockAt + period
        || env.lines[11].w0 != e3 + nbf_env::RelockAt + short_period)
      nbf_log::error("enable_resume: retirements after the new locks");
    foreach (env.lines[j])
      if (!env.lines[j].retired && (env.lines[j].exp_flags != 0 || !env.lines[j].check_data))
        nbf_log::error($sformatf("enable_resume: line %0d is not checked bit-exact", j));

    // Wrong expectations that the checks must catch: a count kept over the clear, a hold by
    // the trigger before it, and an unlock before the fetch ends
    if (plant) begin
      env.enables[3].retire_period = period - 75;
      env.enables[5].retire_period = Gap - 2;
    end
    check_busy_drain = 1'b1;
    fork
      busy_probes(d4 - 20, env.lines.size());
    join_none
    run_enables();

    if (!env.model_only) begin
      longint delivered;
      longint line_out;
      last_word = table_addr(f, big) + 32'(8 * (f.tables[big].word_count() - 1));
      delivered = env.mem.delivered_at.exists(last_word) ? env.mem.delivered_at[last_word] : -1;
      line_out  = eol_cycle.size() > 12 ? eol_cycle[12] - (now() - env.adc.cycle) : -1;
      nbf_log::info($sformatf(
                    "enable_resume: cleared at cycle %0d with %0d bursts outstanding, line 12 out at %0d, table %0d complete at %0d, unlocked at %0d",
                    landed[k_fetch],
                    inflight_at[k_fetch],
                    line_out,
                    big,
                    delivered,
                    unlocked_at[k_fetch]
                    ));
      if (delivered < landed[k_fetch] || inflight_at[k_fetch] == 0 || line_out < 0
          || line_out + 64 > delivered)
        nbf_log::error(
            "enable_resume: the big table's fetch was not the last thing running at the clear");
      else if (plant ? unlocked_at[k_fetch] > delivered : unlocked_at[k_fetch] < delivered)
        nbf_log::error($sformatf(
                       "enable_resume: ingest unlocked at cycle %0d, table %0d complete at %0d",
                       unlocked_at[k_fetch],
                       big,
                       delivered
                       ));
      else if (unlocked_at[k_fetch] > delivered + 2 * 64)
        nbf_log::error($sformatf(
                       "enable_resume: ingest unlocked %0d cycles after table %0d was complete",
                       unlocked_at[k_fetch] - delivered,
                       big
                       ));
    end
    env.finish();
  endtask

endclass
