// Triggers at the edges of their permission: the lock, ENABLE, STOP, commit and the index wrap
class nbf_tests_edges extends nbf_tests_skip;

  typedef enum {
    CtrlClear,
    CtrlSet,
    CtrlStop,
    CtrlCommit
  } ctrl_kind_e;

  // CTRL writes of the plan and the lock each set gives
  int ctrl_index[$];
  ctrl_kind_e ctrl_kind[$];
  // Test writes whose access phase must fall exactly in phase 0 after their planned period
  int timed_index[$];
  bit [11:0] timed_addr[$];
  bit [31:0] timed_data[$];

  // Intervals (clock cycles) seen at the pins: CTRL write access phases and trigger rises
  longint access_seen[$];
  longint rise_seen[$];
  // STATUS reads by the interval of their setup phase, whose value they return, and LOCKED
  longint status_seen[$];
  bit locked_seen[$];
  bit pins_watching;

  // A set planned at e has its access phase in phase 0 of e + 1. The lock window runs from
  // phase 0 of e + 2 to phase 1 of e + 9, and with the valids in phase 0 write index 0 is e + 11.
  localparam int LockIndex = 11;
  // Sets seen so far, to alternate the timed STATUS reads
  int sets_done;

  function new(nbf_env env);
    super.new(env);
  endfunction

  virtual task run_extra(string name, output bit found);
    found = 1'b1;
    case (name)
      "trigger_edges": trigger_edges();
      "trigger_wrap": trigger_wrap();
      default: super.run_extra(name, found);
    endcase
  endtask

  // Permission of a trigger that rises in the given period and phase. A CTRL write planned at
  // index w takes effect in cycle 2w + 3, and every condition is judged in the cycle of the rise.
  function bit permitted(int index, bit phase);
    longint rise = 2 * longint'(index) + longint'(phase);
    bit enabled = 1'b1;
    bit active = 1'b1;
    longint lock = -1_000_000;
    foreach (ctrl_index[k]) begin
      if (2 * longint'(ctrl_index[k]) + 3 > rise) break;
      case (ctrl_kind[k])
        CtrlClear: enabled = 1'b0;
        CtrlSet: begin
          enabled = 1'b1;
          lock = ctrl_index[k] + LockIndex;
        end
        CtrlStop: active = 1'b0;
        CtrlCommit: active = 1'b1;
        default: ;
      endcase
    end
    return enabled && active && index > lock;
  endfunction

  // One trigger with its level width, planned as the permission rule says
  function nbf_line edge_trigger(int index, bit phase, nbf_skip_e skip = SkipNone,
                                 int width = 1);
    nbf_line ln = null;
    if (env.stim.trig_index.size() > 0
        && 2 * index + int'(phase) < 2 * env.stim.trig_index[$] + int'(env.stim.trig_phase[$])
        + (env.trig.width_of.exists(env.stim.trig_index.size() - 1) ?
           env.trig.width_of[env.stim.trig_index.size()-1] : 1) + 1)
      nbf_log::error($sformatf("plan: trigger at %0d phase %0d runs into the one before", index,
                               phase));
    if (permitted(index, phase)) ln = env.count_trigger(index, phase, skip);
    else env.stim.add_trigger(index, phase, skip);
    if (width > 1) env.trig.width_of[env.stim.trig_index.size()-1] = width;
    return ln;
  endfunction

  function void expect_counted(nbf_line ln, bit counted, string what);
    if ((ln != null) != counted)
      nbf_log::error($sformatf("plan: %s %s", what, counted ? "not counted" : "counted"));
  endfunction

  // ENABLE writes go through the enable tests' own checks
  function void edge_disable(int index);
    env.plan_disable(index);
    ctrl_index.push_back(index);
    ctrl_kind.push_back(CtrlClear);
  endfunction

  function void edge_enable(int index);
    env.plan_enable(index);
    ctrl_index.push_back(index);
    ctrl_kind.push_back(CtrlSet);
  endfunction

  function void edge_stop(int index);
    timed_index.push_back(index);
    timed_addr.push_back(RegCtrl);
    timed_data.push_back(32'h5);
    ctrl_index.push_back(index);
    ctrl_kind.push_back(CtrlStop);
    env.frame_committed = 1'b0;
  endfunction

  // Shadow registers well ahead, then the CTRL write alone at its index
  function void edge_commit(int index, nbf_frame f);
    env.plan_write(index - 60, RegFrameBase, f.base);
    env.plan_write(index - 60, RegFrameStride, f.stride);
    env.plan_write(index - 60, RegFrameLines, 32'(f.lines));
    env.plan_write(index - 60, RegFrameMode, env.mode_word(f));
    env.plan_write(index - 60, RegFrameLength, 32'(f.length));
    timed_index.push_back(index);
    timed_addr.push_back(RegCtrl);
    timed_data.push_back(32'h3);
    ctrl_index.push_back(index);
    ctrl_kind.push_back(CtrlCommit);
    env.plan_commit(f);
  endfunction

  task timed_writes();
    foreach (timed_index[k]) begin
      env.adc.wait_index(timed_index[k]);
      env.apb.write(timed_addr[k], timed_data[k]);
    end
  endtask

  // The expectations rely on the cycle of every CTRL write against the trigger pulses, so both
  // are taken from the pins in one process
  task watch_pins();
    longint interval = 0;
    bit trig_before = 1'b0;
    pins_watching = 1'b1;
    forever begin
      @(env.apb_vif.cb);
      interval++;
      if (env.apb_vif.psel && env.apb_vif.penable && env.apb_vif.pwrite
          && env.apb_vif.paddr == RegCtrl)
        access_seen.push_back(interval);
      if (env.apb_vif.psel && env.apb_vif.penable && !env.apb_vif.pwrite
          && env.apb_vif.paddr == RegStatus && env.apb_vif.cb.pready === 1'b1) begin
        status_seen.push_back(interval - 1);
        locked_seen.push_back(env.apb_vif.cb.prdata[0]);
      end
      if (env.adc.vif.trig === 1'b1 && !trig_before) rise_seen.push_back(interval);
      trig_before = env.adc.vif.trig === 1'b1;
    end
  endtask

  function void check_alignment(string test);
    longint offset;
    if (env.model_only) return;
    if (rise_seen.size() != env.stim.trig_index.size()) begin
      nbf_log::error($sformatf("%s: %0d trigger rises at the pin, %0d planned", test,
                               rise_seen.size(), env.stim.trig_index.size()));
      return;
    end
    offset = rise_seen[0] - 2 * longint'(env.stim.trig_index[0]) - longint'(env.stim.trig_phase[0]);
    foreach (rise_seen[k])
    if (rise_seen[k] - offset != 2 * longint'(env.stim.trig_index[k])
        + longint'(env.stim.trig_phase[k]))
      nbf_log::error($sformatf("%s: trigger %0d rose at interval %0d, planned %0d", test, k,
                               rise_seen[k] - offset,
                               2 * env.stim.trig_index[k] + env.stim.trig_phase[k]));
    if (access_seen.size() != ctrl_index.size()) begin
      nbf_log::error($sformatf("%s: %0d CTRL writes at the pin, %0d planned", test,
                               access_seen.size(), ctrl_index.size()));
      return;
    end
    // STATUS.LOCKED from the set to 40 cycles past write index 0. The cycle of write index 0
    // itself is left out, because the register may still hold 0 in it.
    begin
      int sets = 0;
      foreach (ctrl_index[k]) begin
        longint access = 2 * longint'(ctrl_index[k]) + 2;
        longint zero = 2 * longint'(ctrl_index[k] + LockIndex);
        longint early = zero - 2 + longint'(sets % 2);
        longint late = zero + 1 + longint'(sets % 2);
        bit early_seen = 1'b0;
        bit late_seen = 1'b0;
        bit early_value;
        bit late_value;
        if (ctrl_kind[k] != CtrlSet) continue;
        sets++;
        foreach (status_seen[r]) begin
          longint at = status_seen[r] - offset;
          if (at <= access || at > zero + 40 || at == zero) continue;
          if (at == early) begin
            early_seen  = 1'b1;
            early_value = locked_seen[r];
          end
          if (at == late) begin
            late_seen  = 1'b1;
            late_value = locked_seen[r];
          end
          if (locked_seen[r] != (at > zero))
            nbf_log::error($sformatf(
                           "%s: set at %0d, STATUS.LOCKED reads %0d in cycle %0d from write index 0",
                           test,
                           ctrl_index[k],
                           locked_seen[r],
                           at - zero
                           ));
        end
        if (!early_seen || !late_seen)
          nbf_log::error($sformatf(
                         "%s: set at %0d, timed STATUS reads missed cycle %0d or %0d from write index 0",
                         test,
                         ctrl_index[k],
                         early - zero,
                         late - zero
                         ));
        else
          nbf_log::info($sformatf(
                        "%s: set at %0d, STATUS.LOCKED %0d in cycle %0d and %0d in cycle %0d from write index 0",
                        test,
                        ctrl_index[k],
                        early_value,
                        early - zero,
                        late_value,
                        late - zero
                        ));
      end
    end
    foreach (access_seen[k])
    if (access_seen[k] - offset != 2 * longint'(ctrl_index[k]) + 2)
      nbf_log::error($sformatf(
                     "%s: CTRL write %0d planned at %0d has its access phase at interval %0d, the plan needs %0d",
                     test,
                     k,
                     ctrl_index[k],
                     access_seen[k] - offset,
                     2 * ctrl_index[k] + 2
                     ));
  endfunction

  // Two STATUS reads whose values are those of the cycles 2 before and 1 after write index 0,
  // or 1 before and 2 after on every other set. With the access phase of the set in cycle A,
  // the read that follows it returns at the start of A + 4, and each read takes three cycles.
  virtual task lock_reads(int k, inout bit [31:0] status);
    repeat (13 + sets_done % 2) @(env.apb_vif.cb);
    env.apb.read(RegStatus, status);
    env.apb.read(RegStatus, status);
    sets_done++;
  endtask

  // Plays the plan with the enable tests' checks, the timed writes and the pin watch
  task run_edges();
    fork
      watch_pins();
      timed_writes();
    join_none
    run_enables();
  endtask

  function void pin_flags(string test, bit [15:0] expected[$]);
    expect_flags(test, expected);
    foreach (env.lines[j])
    if (env.lines[j].valid && !env.lines[j].check_data)
      nbf_log::error($sformatf("%s: line %0d not compared", test, j));
  endfunction

  // Triggers around every edge of the permission. Held levels count once at their rise. Around
  // each clear and set, a trigger in the cycle the write lands is left out, because the
  // specification does not order a rise and a write in the same cycle.
  task trigger_edges();
    int len = 150;
    int len2 = 120;
    int a;
    int b;
    int c;
    int g;
    int d[5];
    int e[5];
    int s1;
    int c1;
    int s2;
    int c2;
    int w;
    bit [15:0] expected[$];
    nbf_line after_level;
    nbf_line after_lock;
    nbf_line run_last;
    nbf_line commit_first;
    nbf_line stop_level;
    nbf_line commit_last;
    nbf_frame f;
    nbf_frame f2;
    nbf_frame f3;
    if (!require(16, 2)) return;
    f = new_frame(1, 1'b0, 0, 16, len);
    for (int k = 0; k < 12; k++) f.tables.push_back(random_table(f, 8, 0, 60));
    f2 = new_frame(1, 1'b0, 0, 16, len2);
    for (int k = 0; k < 3; k++) f2.tables.push_back(random_table(f2, 6, 0, 60));
    f3 = new_frame(1, 1'b0, 0, 16, len2);
    for (int k = 0; k < 3; k++) f3.tables.push_back(random_table(f3, 6, 0, 60));
    // Tap k - 1 carries weight, so a line triggered at write index 1 reads write index 0
    lagrange_bank(0);
    env.mem.latency = 24;
    env.model.exact_flags = Cut;

    a = first_trigger(f.tables[0]);
    b = a + len + Gap + 20;
    c = b + 100;
    g = c + 3;
    d[0] = g + len + Gap + 30;
    e[0] = d[0] + Lag + len + 200;
    for (int k = 1; k < 5; k++) begin
      d[k] = e[k-1] + 20 + len + Gap + 40;
      e[k] = d[k] + Lag + len + 200;
    end
    s1 = e[4] + 20 + len + Gap + 60;
    c1 = s1 + 400;
    s2 = c1 + 3 + len2 + Gap + 60;
    c2 = s2 + 400;
    setup(f, c2 + Lag + len2 + 700);
    env.place_frame(f2);
    env.place_frame(f3);
    env.stim.fill_noise(rng, 6000);
    env.apb.write(RegIrqEnable, 32'h2);

    // Held levels: both cycles of one period, across two periods from phase 1, and two whole
    // periods, each one line
    expect_counted(edge_trigger(a, 1'b0, SkipWith, 2), 1'b1, "two-cycle level");
    expect_counted(edge_trigger(b, 1'b1, SkipNone, 3), 1'b1, "level from phase 1 over two periods");
    expect_counted(edge_trigger(c, 1'b0, SkipOther, 4), 1'b1, "level of two periods");
    after_level = edge_trigger(g, 1'b0);
    expect_counted(after_level, 1'b1, "trigger after the level");

    // Clear: a rise in the period before the write lands counts, one in phase 1 of the landing
    // period does not
    w = d[0];
    edge_disable(w);
    expect_counted(edge_trigger(w, 1'b1, SkipWith), 1'b1, "trigger in the period of a clear");
    env.enables[$].lines_before = env.lines.size();
    expect_counted(edge_trigger(w + 1, 1'b1), 1'b0, "trigger in phase 1 after a clear");
    expect_counted(edge_trigger(w + 3, 1'b0, SkipWith), 1'b0, "marked trigger after a clear");

    // Lock: everything up to write index 0 is ignored, index 1 counts
    w = e[0];
    edge_enable(w);
    expect_counted(edge_trigger(w + 1, 1'b1, SkipWith), 1'b0, "trigger after a set");
    expect_counted(edge_trigger(w + 5, 1'b0), 1'b0, "trigger in the lock window");
    expect_counted(edge_trigger(w + LockIndex - 1, 1'b0, SkipWith), 1'b0,
                   "trigger before write index 0");
    expect_counted(edge_trigger(w + LockIndex, 1'b0, SkipWith), 1'b0, "trigger at write index 0");
    expect_counted(edge_trigger(w + LockIndex + 1, 1'b0), 1'b1, "trigger at write index 1");

    // A level held across a clear counts once
    w = d[1];
    edge_disable(w);
    expect_counted(edge_trigger(w, 1'b1, SkipWith, 4), 1'b1, "level across a clear");
    env.enables[$].lines_before = env.lines.size();
    expect_counted(edge_trigger(w + 3, 1'b0, SkipWith), 1'b0, "marked trigger after a clear");

    // Write index 0 in phase 1, then index 1 in phase 1
    w = e[1];
    edge_enable(w);
    expect_counted(edge_trigger(w + LockIndex, 1'b1, SkipWith), 1'b0,
                   "phase 1 trigger at write index 0");
    expect_counted(edge_trigger(w + LockIndex + 1, 1'b1, SkipWith), 1'b1,
                   "phase 1 trigger at write index 1");

    // Phase 0 of the period of a clear counts, phase 1 of the next period does not
    w = d[2];
    edge_disable(w);
    expect_counted(edge_trigger(w, 1'b0), 1'b1, "phase 0 trigger in the period of a clear");
    env.enables[$].lines_before = env.lines.size();
    expect_counted(edge_trigger(w + 2, 1'b1, SkipWith), 1'b0, "trigger two periods after a clear");

    // A level that rises before the lock and stays high past write index 1 gives nothing
    w = e[2];
    edge_enable(w);
    expect_counted(edge_trigger(w + LockIndex - 1, 1'b1, SkipWith, 6), 1'b0,
                   "level across the lock");
    after_lock = edge_trigger(w + LockIndex + 3, 1'b0);
    expect_counted(after_lock, 1'b1, "trigger after the level");

    // A level that rises at write index 0 and stays high through index 1 gives nothing, then
    // indices 2 and 3 both count
    w = d[3];
    edge_disable(w);
    w = e[3];
    edge_enable(w);
    expect_counted(edge_trigger(w + LockIndex, 1'b0, SkipWith, 4), 1'b0,
                   "level from write index 0");
    expect_counted(edge_trigger(w + LockIndex + 2, 1'b1), 1'b1, "trigger at write index 2");
    expect_counted(edge_trigger(w + LockIndex + 3, 1'b1, SkipWith), 1'b1,
                   "trigger at write index 3");

    // A trigger in every period from the set on: only those from write index 1 count
    w = d[4];
    edge_disable(w);
    w = e[4];
    edge_enable(w);
    for (int k = 1; k <= 20; k++) begin
      run_last = edge_trigger(w + k, 1'b0, k <= LockIndex ? SkipWith : SkipNone);
      expect_counted(run_last, k > LockIndex, $sformatf("trigger %0d periods after a set", k));
    end

    // STOP: a rise before the write lands counts, one after it does not
    edge_stop(s1);
    expect_counted(edge_trigger(s1, 1'b1, SkipWith), 1'b1, "trigger in the period of a STOP");
    expect_counted(edge_trigger(s1 + 1, 1'b1), 1'b0, "trigger in phase 1 after a STOP");
    expect_counted(edge_trigger(s1 + 4, 1'b0, SkipWith), 1'b0, "marked trigger after a STOP");

    // Commit: a level that rises before it lands gives nothing, the next rise takes table 0
    edge_commit(c1, f2);
    expect_counted(edge_trigger(c1, 1'b1, SkipWith, 4), 1'b0, "level across a commit");
    commit_first = edge_trigger(c1 + 3, 1'b0);
    expect_counted(commit_first, 1'b1, "trigger after a commit");

    // A level across a STOP counts once, and the first rise after the next commit counts
    edge_stop(s2);
    stop_level = edge_trigger(s2, 1'b1, SkipNone, 4);
    expect_counted(stop_level, 1'b1, "level across a STOP");
    edge_commit(c2, f3);
    expect_counted(edge_trigger(c2, 1'b0, SkipWith), 1'b0, "trigger in the period of a commit");
    commit_last = edge_trigger(c2 + 1, 1'b1, SkipWith);
    expect_counted(commit_last, 1'b1, "trigger in phase 1 after a commit");

    env.evaluate();
    expected = '{
        Skipped,
        Cut,
        Skipped | Emptied,
        0,
        Skipped,
        0,
        Skipped,
        Skipped,
        0,
        0,
        Emptied,
        Skipped
    };
    for (int k = LockIndex + 1; k < 20; k++) expected.push_back(Emptied);
    expected.push_back(0);
    expected.push_back(Skipped);
    expected.push_back(0);
    expected.push_back(0);
    expected.push_back(Skipped);
    pin_flags("trigger_edges", expected);
    if (after_level == null || after_lock == null || run_last == null || commit_first == null
        || stop_level == null || commit_last == null)
      nbf_log::error("trigger_edges: planned lines missing");
    else begin
      if (after_level.line_no != 3 || after_lock.line_no != 9
          || run_last.line_no != expected.size() - 5 || run_last.w0 != e[4] + 20)
        nbf_log::error("trigger_edges: planned line numbers");
      if (commit_first.table_index != 0 || commit_first.table_addr != f2.base
          || stop_level.table_index != 1 || commit_last.table_index != 0
          || commit_last.table_addr != f3.base)
        nbf_log::error("trigger_edges: planned table indices after the commits");
    end
    run_edges();
    check_alignment("trigger_edges");
    check_statistics("trigger_edges");
    if (!env.model_only)
      expect_value(RegCurrent, 32'(env.lines.size()), 32'hFFFF, "trigger_edges: CURRENT");
    env.finish();
  endtask

  // The write index wraps 65,536 periods after a lock. Write index 0 after the wrap is not the
  // first period after the lock, so a trigger there counts like any other.
  task trigger_wrap();
    int len = 200;
    int dis = 20;
    int en = 200;
    int lock;
    int wrap;
    bit [15:0] expected[$];
    nbf_frame f;
    if (!require(16, 2)) return;
    f = new_frame(1, 1'b0, 0, 16, len);
    for (int k = 0; k < 8; k++) f.tables.push_back(random_table(f, 8, 0, 60));
    lagrange_bank(0);
    env.mem.latency = 24;
    env.model.exact_flags = Cut;
    lock = en + LockIndex;
    wrap = lock + 65536;
    setup(f, wrap + 300 + Lag + len + 700);
    env.stim.fill_noise(rng, 6000);

    edge_disable(dis);
    edge_enable(en);
    expect_counted(edge_trigger(lock + 20, 1'b0), 1'b1, "first line after the lock");
    expect_counted(edge_trigger(lock + 2000, 1'b1, SkipWith), 1'b1, "marked line");

    // A line whose taps lie before the wrap and whose outputs come after it
    expect_counted(edge_trigger(wrap - 400, 1'b1), 1'b1, "line across the wrap");

    // A trigger in every period from write index 65,533 to 2 after the wrap, so that index 0
    // is hit even if the lock lands a period late. The last gives the real line.
    expect_counted(edge_trigger(wrap - 3, 1'b0), 1'b1, "trigger before the wrap");
    expect_counted(edge_trigger(wrap - 2, 1'b0), 1'b1, "trigger before the wrap");
    expect_counted(edge_trigger(wrap - 1, 1'b1), 1'b1, "trigger before the wrap");
    expect_counted(edge_trigger(wrap, 1'b1), 1'b1, "trigger at write index 0 after the wrap");
    expect_counted(edge_trigger(wrap + 1, 1'b1), 1'b1, "trigger after the wrap");
    expect_counted(edge_trigger(wrap + 2, 1'b1, SkipWith), 1'b1, "trigger after the wrap");
    expect_counted(edge_trigger(wrap + 300, 1'b0, SkipNone, 3), 1'b1, "level after the wrap");
    env.evaluate();
    expected = '{0, Skipped, 0, Emptied, Emptied, Emptied, Emptied, Emptied, Skipped, 0};
    pin_flags("trigger_wrap", expected);
    run_edges();
    check_alignment("trigger_wrap");
    check_statistics("trigger_wrap");
    if (!env.model_only)
      expect_value(RegCurrent, 32'(env.lines.size()), 32'hFFFF, "trigger_wrap: CURRENT");
    env.finish();
  endtask

endclass
