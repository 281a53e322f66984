// Lock start, tables given up before their swap, and swaps far apart in line numbers
class nbf_tests_control extends nbf_tests_edges;

  // APB accesses, trigger rises and the first ADC valid as seen at the pins, in clock cycles of
  // the watch. Writes are kept by their access phase, reads by their setup phase, whose value
  // they return.
  longint pin_cycle;
  longint write_at[$];
  bit [11:0] write_addr[$];
  bit [31:0] write_data[$];
  longint read_at[$];
  bit [11:0] read_addr[$];
  bit [31:0] read_data[$];
  longint trig_rise[$];
  longint valid_from = -1;
  bit control_watching;

  // Fetch state field of CURRENT
  localparam int FetchGood = 2;

  function new(nbf_env env);
    super.new(env);
  endfunction

  task run_control(string name);
    case (name)
      "lock_needs_enable": lock_needs_enable();
      "current_after_stop": current_after_stop();
      "current_after_empty": current_after_empty();
      "current_after_retire": current_after_retire();
      "swaps_far_apart": swaps_far_apart(1'b0);
      "swaps_after_retirements": swaps_far_apart(1'b1);
      default: nbf_log::error($sformatf("unknown control test %s", name));
    endcase
  endtask

  // Pin watch
  task watch_control_pins();
    bit trig_before = 1'b0;
    if (control_watching) return;
    control_watching = 1'b1;
    forever begin
      @(env.apb_vif.cb);
      pin_cycle++;
      // Every value here is that of the cycle that ends at this edge
      if (env.apb_vif.psel && env.apb_vif.penable && env.apb_vif.cb.pready === 1'b1) begin
        if (env.apb_vif.pwrite) begin
          write_at.push_back(pin_cycle - 1);
          write_addr.push_back(env.apb_vif.paddr);
          write_data.push_back(env.apb_vif.pwdata);
        end else begin
          read_at.push_back(pin_cycle - 2);
          read_addr.push_back(env.apb_vif.paddr);
          read_data.push_back(env.apb_vif.cb.prdata);
        end
      end
      if (env.adc.vif.trig === 1'b1 && !trig_before) trig_rise.push_back(pin_cycle - 1);
      trig_before = env.adc.vif.trig === 1'b1;
      if (valid_from < 0 && (|env.adc.vif.adc_valid) === 1'b1) valid_from = pin_cycle - 1;
    end
  endtask

  // Watch cycle of phase 0 of plan index 0, from the trigger rises, which must all match the plan
  function longint plan_origin(string test);
    longint origin;
    if (trig_rise.size() != env.stim.trig_index.size() || trig_rise.size() == 0) begin
      nbf_log::error($sformatf(
                     "%s: %0d trigger rises at the pin, %0d planned",
                     test,
                     trig_rise.size(),
                     env.stim.trig_index.size()
                     ));
      return 0;
    end
    origin = trig_rise[0] - 2 * longint'(env.stim.trig_index[0]) - longint'(env.stim.trig_phase[0]);
    foreach (trig_rise[k])
    if (trig_rise[k] - origin != 2 * longint'(env.stim.trig_index[k]) + longint'(env.stim.trig_phase[k]))
      nbf_log::error($sformatf(
                     "%s: trigger %0d rose in plan cycle %0d, planned %0d",
                     test,
                     k,
                     trig_rise[k] - origin,
                     2 * env.stim.trig_index[k] + env.stim.trig_phase[k]
                     ));
    return origin;
  endfunction

  // CURRENT read back to back from one plan index to another
  task poll_current(int from, int to);
    bit [31:0] value;
    env.adc.wait_index(from);
    while (env.adc.index() <= to) env.apb.read(RegCurrent, value);
  endtask

  // No CURRENT read whose value is from plan cycles lo to hi may give fetch state 2
  function void expect_not_good(string test, longint origin, longint lo, longint hi);
    int reads = 0;
    foreach (read_at[r]) begin
      longint at = read_at[r] - origin;
      if (read_addr[r] != RegCurrent || at < lo || at > hi) continue;
      reads++;
      if (read_data[r][18:16] == 3'(FetchGood))
        nbf_log::error($sformatf(
                       "%s: CURRENT reads 0x%08h (fetch state good) in plan cycle %0d, index %0d",
                       test,
                       read_data[r],
                       at,
                       at / 2
                       ));
    end
    if (reads < (hi - lo) / 4)
      nbf_log::error($sformatf(
                     "%s: %0d CURRENT reads from plan cycle %0d to %0d", test, reads, lo, hi));
  endfunction

  // The last CURRENT read before a plan cycle must show a good table and the next line number
  function void expect_good_before(string test, longint origin, longint end_cycle, int line_no);
    bit found = 1'b0;
    bit [31:0] value;
    longint at;
    foreach (read_at[r]) begin
      if (read_addr[r] != RegCurrent || read_at[r] - origin >= end_cycle) continue;
      found = 1'b1;
      value = read_data[r];
      at = read_at[r] - origin;
    end
    if (!found)
      nbf_log::error($sformatf("%s: no CURRENT read before plan cycle %0d", test, end_cycle));
    else if (value[18:0] != {3'(FetchGood), 16'(line_no)})
      nbf_log::error($sformatf(
                     "%s: CURRENT reads 0x%08h in plan cycle %0d, the plan needs line %0d with its table good",
                     test,
                     value,
                     at,
                     line_no
                     ));
  endfunction

  // A commit with ENABLE clear starts the fetch of table 0 while the ADC valids are still low.
  // The ADC starts 300 cycles after the commit, every channel in one parity, and ENABLE is set
  // 12 cycles later. +ADC_PARITY=0 puts the valids in the parity of the set's access phase,
  // +ADC_PARITY=1 in the other. The lock must come from the valids after the set.
  task lock_needs_enable();
    int len = 40;
    int start_after = 300;
    int enable_after = 312;
    int parity;
    int lock;
    int t0;
    int t1;
    longint commit_cycle;
    longint commit_at = -1;
    longint enable_at = -1;
    longint origin;
    bit near_seen = 1'b0;
    bit after_seen = 1'b0;
    bit run_done = 1'b0;
    bit [31:0] value;
    nbf_frame f;
    if (!require(64, 4)) return;
    if (!$value$plusargs("ADC_PARITY=%d", parity)) parity = 0;
    if (!env.adc.quiet) nbf_log::error("lock_needs_enable: the ADC valids were not held low");
    f = new_frame(2, 1'b0, 0, 64, len);
    for (int k = 0; k < 2; k++) f.tables.push_back(random_table(f, 80));
    if (f.tables[0].word_count() != 978)
      nbf_log::error($sformatf("lock_needs_enable: table has %0d words", f.tables[0].word_count()));
    env.stim = new(2500);
    env.place_frame(f);
    env.stim.fill_noise(rng, 6000);

    // Plan index 0 is the first valid, so the set's access phase A is in plan cycle 12 or 11.
    // Write index 0 falls in A + 20 with the valids in the parity of A and in A + 19 otherwise.
    lock = (enable_after - start_after) / 2 + 10 - parity;
    t0   = lock + 8;
    t1   = t0 + 1200;
    env.plan_commit(f);
    void'(env.plan_trigger(t0));
    void'(env.plan_trigger(t1, 1'b1));
    env.lock_cycle = env.adc.cycle;
    env.evaluate();
    env.expect_clean();

    fork
      watch_control_pins();
    join_none
    env.write_common();
    env.write_frame(f);
    env.apb.read(RegStatus, value);

    // Commit with ENABLE clear, then the ADC in the chosen parity
    @(env.adc.tick);
    commit_cycle = env.adc.cycle + 2;
    env.apb.write(RegCtrl, 32'h2);
    env.adc.parity = 1'((commit_cycle + longint'(start_after + parity)) & 1);
    while (env.adc.cycle < commit_cycle + 100) @(env.adc.tick);
    env.apb.read(RegStatus, value);
    while (env.adc.cycle < commit_cycle + 250) @(env.adc.tick);
    env.apb.read(RegStatus, value);
    while (env.adc.cycle < commit_cycle + start_after - 1) @(env.adc.tick);
    fork
      begin
        env.run(1'b0);
        run_done = 1'b1;
      end
    join_none

    // ENABLE, then STATUS every three cycles from the value of cycle A + 3
    while (env.adc.cycle < commit_cycle + enable_after - 2) @(env.adc.tick);
    env.enabled = 1'b1;
    env.write_ctrl();
    @(env.apb_vif.cb);
    for (int k = 0; k < 12; k++) env.apb.read(RegStatus, value);
    wait (run_done);
    env.apb.read(RegStatus, value);
    if (value[1:0] != 2'b11)
      nbf_log::error($sformatf("lock_needs_enable: STATUS 0x%08h after the lines", value));

    // Stimulus at the pins
    foreach (write_at[k]) begin
      if (write_addr[k] != RegCtrl) continue;
      if (write_data[k] == 32'h2) commit_at = write_at[k];
      if (write_data[k] == 32'h1) enable_at = write_at[k];
    end
    origin = plan_origin("lock_needs_enable");
    if (commit_at < 0 || enable_at < 0) begin
      nbf_log::error("lock_needs_enable: commit or ENABLE write not seen at the pins");
    end else begin
      nbf_log::info($sformatf(
                    "lock_needs_enable: commit in cycle C, first valid in C + %0d, ENABLE access phase in C + %0d",
                    valid_from - commit_at,
                    enable_at - commit_at
                    ));
      if (enable_at - commit_at != enable_after || valid_from - commit_at != start_after + parity
          || origin != valid_from)
        nbf_log::error("lock_needs_enable: the stimulus missed its cycles");
    end

    // LOCKED stays 0 until A + 18, and the lock is there by A + 22
    foreach (read_at[r]) begin
      longint offset = read_at[r] - enable_at;
      bit locked = read_data[r][0];
      if (read_addr[r] != RegStatus) continue;
      if (offset <= 18 && locked)
        nbf_log::error($sformatf(
                       "lock_needs_enable: STATUS.LOCKED reads 1 in cycle A %s %0d",
                       offset < 0 ? "-" : "+",
                       offset < 0 ? -offset : offset
                       ));
      if (offset >= 22 && !locked)
        nbf_log::error($sformatf("lock_needs_enable: STATUS.LOCKED reads 0 in cycle A + %0d", offset
                       ));
      if (offset >= 16 && offset <= 18) near_seen = 1'b1;
      if (offset >= 22 && offset <= 26) after_seen = 1'b1;
      if (offset >= 0 && offset <= 30)
        nbf_log::info($sformatf(
                      "lock_needs_enable: STATUS.LOCKED %0d in cycle A + %0d", locked, offset));
    end
    if (!near_seen || !after_seen)
      nbf_log::error("lock_needs_enable: no STATUS read near A + 18 or A + 22");
    env.finish();
  endtask

  // Table 0 arrives and waits, then STOP discards it. The lines that follow run on a new frame.
  task current_after_stop();
    int len = 100;
    int t0;
    int t1;
    longint limit;
    bit [31:0] value;
    bit [31:0] last_word;
    nbf_frame f;
    nbf_frame f2;
    if (!require(16, 2)) return;
    f = new_frame(1, 1'b0, 0, 16, len);
    for (int k = 0; k < 2; k++) f.tables.push_back(random_table(f, 6));
    f2 = new_frame(1, 1'b0, 0, 16, len);
    for (int k = 0; k < 2; k++) f2.tables.push_back(random_table(f2, 6));
    setup(f, 2000);
    env.place_frame(f2);
    env.stim.fill_noise(rng, 6000);

    limit = now() + 2 * longint'(fetch_periods(f.tables[0]));
    do env.apb.read(RegCurrent, value); while (value[18:16] != 3'(FetchGood) && now() < limit);
    last_word = table_addr(f, 0) + 32'(8 * (f.tables[0].word_count() - 1));
    if (value != {13'd0, 3'(FetchGood), 16'd0} || !env.mem.delivered_at.exists(last_word))
      nbf_log::error($sformatf(
                     "current_after_stop: CURRENT 0x%08h, table 0 never waited good", value));

    env.apb.write(RegCtrl, 32'h5);
    repeat (300) @(env.ctl.cb);
    expect_value(RegCurrent, 32'h0, 32'h7_FFFF,
                 "current_after_stop: CURRENT 300 cycles after STOP");
    expect_value(RegStatus, 32'h1, 32'hF, "current_after_stop: STATUS 300 cycles after STOP");

    env.plan_frame_commit(20, f2);
    t0 = 20 + first_trigger(f2.tables[0]);
    t1 = t0 + len + Gap + 100;
    void'(env.plan_trigger(t0));
    void'(env.plan_trigger(t1, 1'b1));
    env.evaluate();
    env.expect_clean();
    if (env.lines.size() != 2 || env.lines[0].table_addr != table_addr(
            f2, 0
        ) || env.lines[1].table_addr != table_addr(
            f2, 1
        ))
      nbf_log::error("current_after_stop: planned lines");
    fork
      begin
        env.adc.wait_index(t1 - 5);
        expect_value(RegCurrent, {13'd0, 3'(FetchGood), 16'd1}, 32'h7_FFFF,
                     "current_after_stop: CURRENT while the new frame's first line waits");
      end
    join_none
    env.run(1'b0);
    expect_value(RegCurrent, {13'd0, 3'(FetchGood), 16'd2}, 32'h7_FFFF,
                 "current_after_stop: CURRENT after the lines");
    env.finish();
  endtask

  // Line 0 waits with its table good, then triggers in consecutive periods make it and every
  // line after it empty but the last. No table can be good while the run lasts.
  task current_after_empty();
    int len = 100;
    int run = 30;
    int t0;
    int t2;
    longint origin;
    bit [15:0] expected[$];
    nbf_frame f;
    if (!require(16, 2)) return;
    f = new_frame(1, 1'b0, 0, 16, len);
    for (int k = 0; k < 4; k++) f.tables.push_back(random_table(f, 6));
    setup(f, 2500);
    env.stim.fill_noise(rng, 6000);

    t0 = fetch_periods(f.tables[0]) + 20;
    t2 = t0 + run + len + Gap + 100;
    void'(env.plan_trigger(t0));
    for (int k = 1; k <= run; k++) void'(env.plan_trigger(t0 + k));
    void'(env.plan_trigger(t2, 1'b1));
    env.evaluate();
    for (int k = 0; k < run; k++) expected.push_back(Emptied);
    expected.push_back(0);
    expected.push_back(0);
    expect_flags("current_after_empty", expected);
    foreach (env.lines[j])
      if (env.lines[j].valid && !env.lines[j].check_data)
        nbf_log::error($sformatf("current_after_empty: line %0d not compared", j));

    fork
      watch_control_pins();
      poll_current(t0 - 8, t0 + run + 12);
    join_none
    env.run(1'b0);
    origin = plan_origin("current_after_empty");
    expect_good_before("current_after_empty", origin, 2 * longint'(t0), 0);
    // The empty line's record may leave in the second period after the trigger, and by then its
    // table must be given up
    expect_not_good("current_after_empty", origin, 2 * longint'(t0 + 3),
                    2 * longint'(t0 + run + 10));
    expect_value(RegCurrent, {13'd0, 3'(FetchGood), 16'(env.lines.size())}, 32'h7_FFFF,
                 "current_after_empty: CURRENT after the lines");
    env.finish();
  endtask

  // Table 1 fails its CRC, so table 2 is fetched ahead and waits good for its untriggered line.
  // WATCHDOG at 1 after line 1 retires that line and one more in every period until a trigger.
  // No table can be good while the retirements last.
  task current_after_retire();
    int len = 100;
    int run = 40;
    int t0;
    int t1;
    int t2;
    int t3;
    longint origin;
    bit [15:0] expected[$];
    nbf_frame f;
    if (!require(16, 2)) return;
    f = new_frame(1, 1'b0, 0, 16, len);
    for (int k = 0; k < 8; k++) f.tables.push_back(random_table(f, 6));
    setup(f, 3000);
    env.stim.fill_noise(rng, 6000);
    flip(table_addr(f, 1), f.tables[1].word_count() - 1, 0);

    t0 = first_trigger(f.tables[0]);
    t1 = t0 + Lag + 500;
    t2 = t1 + Gap + run;
    t3 = t2 + len + Gap + 100;
    void'(env.plan_trigger(t0));
    void'(env.plan_trigger(t1));
    env.plan_write(t1 + 2, RegWatchdog, 32'd1);
    for (int k = 0; k < run; k++) void'(env.plan_retire(t1 + Gap + k));
    void'(env.plan_trigger(t2, 1'b1));
    env.plan_write(t2 + 2, RegWatchdog, 32'd0);
    void'(env.plan_trigger(t3));
    env.evaluate();
    expected.push_back(0);
    expected.push_back(16'(1 << FlagTableCrc));
    for (int k = 0; k < run; k++) expected.push_back(Missing);
    expected.push_back(0);
    expected.push_back(0);
    expect_flags("current_after_retire", expected);
    foreach (env.lines[j])
      if (env.lines[j].valid && !env.lines[j].check_data)
        nbf_log::error($sformatf("current_after_retire: line %0d not compared", j));

    fork
      watch_control_pins();
      poll_current(t1 + 4, t2 + 12);
    join_none
    env.run(1'b0);
    origin = plan_origin("current_after_retire");
    expect_good_before("current_after_retire", origin, 2 * longint'(t1 + Gap), 2);
    // As with an empty line, the retired line's table is given up by the second period after it
    expect_not_good("current_after_retire", origin, 2 * longint'(t1 + Gap + 2),
                    2 * longint'(t2 + 10));
    expect_value(RegCurrent, {13'd0, 3'(FetchGood), 16'(env.lines.size())}, 32'h7_FFFF,
                 "current_after_retire: CURRENT after the lines");
    env.finish();
  endtask

  // One line, then 32,800 more lines in consecutive periods, empty but the last, or retired by a
  // WATCHDOG of 1 until a trigger. The two lines that swap are 32,800 or 32,801 line numbers
  // apart, more than half the 16-bit line number range.
  task swaps_far_apart(bit retire);
    int len = 64;
    int count = 32800;
    int t0;
    int t;
    int last;
    bit [15:0] expected[$];
    nbf_frame f;
    string test = retire ? "swaps_after_retirements" : "swaps_far_apart";
    if (!require(16, 2)) return;
    f = new_frame(1, 1'b0, 0, 16, len);
    for (int k = 0; k < 4; k++) f.tables.push_back(random_table(f, 2));
    env.mem.latency = 16;
    t0 = first_trigger(f.tables[0]);
    t = t0 + len + Lag + 20;
    setup(f, t + count + Gap + Lag + len + 700);
    env.stim.fill_noise(rng, 6000);

    void'(env.plan_trigger(t0));
    if (retire) begin
      env.plan_write(t0 + 2, RegWatchdog, 32'd1);
      for (int k = 0; k < count; k++) void'(env.plan_retire(t0 + Gap + k));
      last = t0 + Gap + count;
      void'(env.plan_trigger(last));
      env.plan_write(last + 2, RegWatchdog, 32'd0);
    end else begin
      for (int k = 0; k < count; k++) void'(env.plan_trigger(t + k));
      last = t + count - 1;
    end
    env.evaluate();
    expected.push_back(0);
    for (int k = 0; k < count - 1; k++) expected.push_back(retire ? Missing : Emptied);
    if (retire) expected.push_back(Missing);
    expected.push_back(0);
    expect_flags(test, expected);
    if (env.lines[$].line_no - env.lines[0].line_no <= 32767 || env.lines[$].w0 != last
        || !env.lines[0].check_data || !env.lines[$].check_data)
      nbf_log::error($sformatf("%s: planned lines", test));

    env.run(1'b0);
    if (!env.model_only) begin
      if (env.sb.eol_beats != env.lines.size())
        nbf_log::error(
            $sformatf(
            "%s: %0d end-of-line beats for %0d lines", test, env.sb.eol_beats, env.lines.size()));
      expect_value(RegCntBase, 32'(env.lines.size()), '1, {test, ": CNT_LINES"});
      expect_value(12'(RegCntBase + 4), 32'(env.lines.size() - 2), '1, {test, ": CNT_DAMAGED"});
      expect_value(RegCurrent, 32'(env.lines.size()), 32'hFFFF, {test, ": CURRENT"});
    end
    env.finish();
  endtask

endclass
