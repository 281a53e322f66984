// Testbench environment with the components, register access tasks, line planning and the run
class nbf_frame;
  bit [31:0] base;
  bit [31:0] stride;
  int lines = 1;
  int beams_log2 = 2;
  bit half;
  int first;
  int width = 64;
  int length = 1024;
  nbf_table_spec tables[$];
endclass

typedef struct {
  int index;
  bit [11:0] addr;
  bit [31:0] data;
} nbf_action_t;

// A write of CTRL.ENABLE in the plan, with the lines triggered or retired before it
typedef struct {
  int index;
  bit enable;
  int lines_before;
  int slack;
  int drain_deadline;
  bit frame_active;
  // Retirements planned from the new lock of a set, before any trigger
  int retire_period;
  int retire_count;
} nbf_enable_t;

class nbf_env;
  // Periods after an ENABLE set in which a trigger is surely ignored, in which the lock lands,
  // and by which the lock is sure. A set whose access phase falls in phase 0 of e + 1 has write
  // index 0 at e + 11.
  localparam int LockPeriods = 8;
  localparam int RelockAt = 11;
  localparam int RelockSettle = 24;

  virtual nbf_ctl_if ctl;
  virtual nbf_apb_if apb_vif;
  string test;
  int seed;
  nbf_rng rng;
  nbf_model model;
  nbf_adc_driver adc;
  nbf_trig_driver trig;
  nbf_apb_driver apb;
  nbf_axi_mem mem;
  nbf_axis_sink sink;
  nbf_scoreboard sb;
  nbf_tau_monitor taus;

  nbf_stim stim;
  nbf_line lines[$];
  nbf_action_t actions[$];
  nbf_enable_t enables[$];
  int lead = 16;
  bit model_only;
  string out_file = "";
  longint limit_cycles = 400_000;
  int drain_periods = 64;
  bit summary;
  int hangs;

  // Register state that the planned lines will see
  nbf_frame frame;
  int table_index;
  int stuck_run = 256;
  int watchdog = 0;
  int out_shift = 4;
  bit [63:0] ch_enable = '1;
  int coef[64];
  bit enabled;
  bit frame_committed;

  // Watchdog count of the plan: where it last started and whether a trigger started it
  // (wd_start is -1 after a commit, whose landing cycle the plan does not fix)
  int wd_start = -1;
  bit wd_after_trigger;

  nbf_rng mem_rng;
  nbf_rng sink_rng;
  longint lock_cycle;
  bit finished;
  bit phase_forced;
  bit force_phase;
  bit verbose;

  function new(virtual nbf_ctl_if ctl, virtual nbf_adc_if adc_vif, virtual nbf_apb_if apb_vif,
               virtual nbf_axi_if axi_vif, virtual nbf_axis_if axis_vif,
               virtual nbf_probe_if probe_vif, string test, int seed);
    this.ctl = ctl;
    this.apb_vif = apb_vif;
    this.test = test;
    this.seed = seed;
    rng = new(longint'(seed));
    model = new();
    adc = new(adc_vif, rng.range(0, 1));
    trig = new(adc_vif, adc);
    apb = new(apb_vif);
    mem_rng = new(longint'(seed) + 1);
    sink_rng = new(longint'(seed) + 2);
    mem = new(axi_vif, mem_rng);
    mem.adc = adc;
    sb = new();
    sink = new(axis_vif, sink_rng, sb);
    sink.adc = adc;
    taus = new(probe_vif, adc);
    for (int k = 0; k < 64; k++) coef[k] = (k % 4 == 1) ? 4096 : 0;
  endfunction

  // The reset falls after time 0 so that the asynchronous reset of every flop sees an edge
  task start();
    ctl.rst_n = 1'b1;
    #1;
    ctl.rst_n = 1'b0;
    fork
      adc.run();
      trig.run();
      mem.run();
      sink.run();
      taus.run();
      hang_watch();
      apb.idle();
    join_none
    repeat (5) @(posedge ctl.clk);
    #1;
    ctl.rst_n = 1'b1;
    // The first access goes out two edges after the block leaves reset
    @(ctl.cb iff ctl.block_rst_n === 1'b1);
    @(ctl.cb);
  endtask

  task hang_watch();
    longint cycle = 0;
    forever begin
      @(ctl.cb);
      cycle++;
      if (cycle > limit_cycles) begin
        hangs++;
        nbf_log::error($sformatf("hang: test still running after %0d cycles", limit_cycles));
        finish(1'b0);
      end
    end
  endtask

  // Registers
  task write_ctrl(bit commit = 0, bit stop = 0, bit coef_commit = 0);
    apb.write(RegCtrl, {28'd0, coef_commit, stop, commit, enabled});
  endtask

  function bit [31:0] mode_word(nbf_frame f);
    bit [31:0] w = '0;
    w[1:0] = 2'(f.beams_log2);
    w[2] = f.half;
    w[13:8] = 6'(f.first);
    w[22:16] = 7'(f.width);
    return w;
  endfunction

  task write_frame(nbf_frame f);
    apb.write(RegFrameBase, f.base);
    apb.write(RegFrameStride, f.stride);
    apb.write(RegFrameLines, 32'(f.lines));
    apb.write(RegFrameMode, mode_word(f));
    apb.write(RegFrameLength, 32'(f.length));
  endtask

  task write_coefs(int values[64]);
    for (int k = 0; k < 64; k++) apb.write(12'(RegCoefBase + 4 * k), {18'd0, 14'(values[k])});
  endtask

  task write_common();
    apb.write(RegStuckRun, 32'(stuck_run));
    apb.write(RegWatchdog, 32'(watchdog));
    apb.write(RegOutShift, 32'(out_shift));
    apb.write(RegChEnableLo, ch_enable[31:0]);
    apb.write(RegChEnableHi, ch_enable[63:32]);
  endtask

  // Lock to the ADC phase and note how many lead-in samples follow the lock
  task enable_and_lock();
    bit [31:0] status;
    int polls = 0;
    enabled = 1'b1;
    write_ctrl();
    do begin
      apb.read(RegStatus, status);
      polls++;
    end while (!status[0] && polls < 64);
    if (!status[0]) nbf_log::error("STATUS.LOCKED never set after ENABLE");
    lock_cycle = adc.cycle;
  endtask

  // Tables of a frame, placed at base + j * stride
  function void place_frame(nbf_frame f);
    int max_words = 0;
    foreach (f.tables[j])
    if (f.tables[j].word_count() > max_words) max_words = f.tables[j].word_count();
    if (f.stride == 0) f.stride = 32'(((max_words * 8 + 63) / 64) * 64 + 8 * rng.range(0, 8));
    f.lines = f.tables.size();
    foreach (f.tables[j]) begin
      bit [63:0] words[$];
      model.encode(f.tables[j], words);
      mem.load(f.base + f.stride * 32'(j), words);
    end
  endfunction

  // Line planning, in index order
  function void plan_commit(nbf_frame f);
    if (enables.size() > 0 && !enables[$].enable)
      nbf_log::error("plan: a commit sets ENABLE, so it cannot be planned while ENABLE is clear");
    frame = f;
    table_index = 0;
    frame_committed = 1'b1;
    wd_start = -1;
  endfunction

  // ENABLE clear and set
  // The CTRL write of a clear planned at index d lands in period d + 1, so a trigger up to d - 1
  // is counted and one from d + 2 on is ignored. Setting ENABLE at e starts a lock that watches
  // 8 periods from e + 2 and lands at e + 11, so triggers up to e + 8 are ignored as well.
  // The frame outlasts the clear, so the table index carries on, and the watchdog count starts
  // from zero at the new lock.
  function void plan_disable(int index, int slack = 64);
    nbf_enable_t ev;
    if (enables.size() > 0 && !enables[$].enable)
      nbf_log::error($sformatf("plan: ENABLE cleared at %0d while already clear", index));
    if (stim.trig_index.size() > 0 && stim.trig_index[$] >= index)
      nbf_log::error(
          $sformatf(
          "plan: ENABLE cleared at %0d, not after the trigger at %0d", index, stim.trig_index[$]));
    ev.index = index;
    ev.enable = 1'b0;
    ev.lines_before = lines.size();
    ev.slack = slack;
    ev.drain_deadline = index;
    ev.frame_active = frame_committed;
    ev.retire_period = 0;
    ev.retire_count = 0;
    enables.push_back(ev);
  endfunction

  function void plan_enable(int index);
    nbf_enable_t ev;
    if (enables.size() == 0 || enables[$].enable)
      nbf_log::error($sformatf("plan: ENABLE set at %0d while already set", index));
    ev.index = index;
    ev.enable = 1'b1;
    ev.lines_before = lines.size();
    ev.slack = 0;
    ev.drain_deadline = index;
    ev.frame_active = frame_committed;
    ev.retire_period = 0;
    ev.retire_count = 0;
    enables.push_back(ev);
    wd_start = index + RelockAt;
    wd_after_trigger = 1'b0;
  endfunction

  // Whether a trigger or retirement at this index counts, with an error where the plan would
  // rely on the cycle in which a CTRL write lands. A retirement predicted from the new lock
  // (from_lock) may fall while the lock settles, because its count starts at the lock.
  function bit counted_at(int index, string what, bit from_lock = 1'b0);
    nbf_enable_t ev;
    if (enables.size() == 0) return 1'b1;
    ev = enables[$];
    if (index < ev.index) begin
      nbf_log::error($sformatf(
                     "plan: %s at %0d before the ENABLE write at %0d", what, index, ev.index));
      return 1'b0;
    end
    if (!ev.enable) begin
      if (index <= ev.index + 1)
        nbf_log::error(
            $sformatf(
            "plan: %s at %0d in the period that ENABLE is cleared (%0d)", what, index, ev.index));
      return 1'b0;
    end
    if (index <= ev.index + LockPeriods) return 1'b0;
    if (index < ev.index + RelockSettle && !from_lock)
      nbf_log::error(
          $sformatf(
          "plan: %s at %0d while the lock after ENABLE at %0d settles", what, index, ev.index));
    return 1'b1;
  endfunction

  // A trigger that the block does not count is still pulsed, and gives no line (null). With skip
  // the trigger carries trig_skip_i, and its line ends with TX_SKIPPED.
  function nbf_line plan_trigger(int index, bit phase = 1'b0, nbf_skip_e skip = SkipNone);
    nbf_line ln;
    if (phase_forced) phase = force_phase;

    // Pulses need a low cycle between them to give two rising edges
    if (stim.trig_index.size() > 0
        && 2 * index + int'(phase) < 2 * stim.trig_index[$] + int'(stim.trig_phase[$]) + 2)
      nbf_log::error($sformatf(
                     "plan: trigger at %0d phase %0d runs into the one before", index, phase));
    if (!counted_at(index, "trigger")) begin
      stim.add_trigger(index, phase, skip);
      return null;
    end
    return count_trigger(index, phase, skip);
  endfunction

  // A trigger that the test has already decided the block counts
  function nbf_line count_trigger(int index, bit phase = 1'b0, nbf_skip_e skip = SkipNone);
    nbf_line ln = new();
    ln.line_no = lines.size();
    ln.w0 = index;
    ln.trig_phase = phase;
    ln.tx_skipped = skip != SkipNone;
    ln.beams_log2 = frame.beams_log2;
    ln.half = frame.half;
    ln.first = frame.first;
    ln.width = frame.width;
    ln.length = frame.length < 1 ? 1 : frame.length > MaxLen ? MaxLen : frame.length;
    ln.table_index = table_index;
    ln.table_addr = frame.base + frame.stride * 32'(table_index);
    ln.out_shift = out_shift;
    ln.ch_enable = ch_enable;
    ln.coef = coef;
    table_index = (table_index + 1) % (frame.lines == 0 ? 1 : frame.lines);
    lines.push_back(ln);
    stim.add_trigger(index, phase, skip);
    wd_start = index;
    wd_after_trigger = 1'b1;
    return ln;
  endfunction

  // A one-cycle trig_skip_i pulse with no trigger in its sample period, which must do nothing
  function void plan_skip_pulse(int index, bit phase = 1'b0);
    foreach (stim.trig_index[k])
    if (stim.trig_index[k] == index)
      nbf_log::error($sformatf("plan: skip pulse at %0d in the period of a trigger", index));
    stim.add_skip_pulse(index, phase);
  endfunction

  // A line the watchdog retires at about this index
  function nbf_line plan_retire(int index, bit from_lock = 1'b0);
    nbf_line ln = new();
    if (!counted_at(index, "retirement", from_lock))
      nbf_log::error($sformatf("plan: retirement at %0d while ENABLE is clear or locking", index));
    ln.line_no = lines.size();
    ln.w0 = index;
    ln.retired = 1'b1;
    // The settings decide which checks its table fails
    ln.beams_log2 = frame.beams_log2;
    ln.half = frame.half;
    ln.first = frame.first;
    ln.width = frame.width;
    if (stim.trig_index.size() > 0 && index < stim.trig_index[$] + Gap)
      nbf_log::error($sformatf(
                     "plan: retirement at %0d sooner than GAP after the trigger at %0d",
                     index,
                     stim.trig_index[$]
                     ));
    ln.table_index = table_index;
    ln.table_addr = frame.base + frame.stride * 32'(table_index);
    table_index = (table_index + 1) % (frame.lines == 0 ? 1 : frame.lines);
    lines.push_back(ln);
    wd_start = index;
    wd_after_trigger = 1'b0;
    return ln;
  endfunction

  // Exact index of the next retirement: WATCHDOG periods after the last counted trigger,
  // retirement or new lock, and never sooner than GAP after a trigger. A trigger before a clear
  // holds back nothing after the new lock.
  function int watchdog_due();
    int period = watchdog;
    if (period == 0 || wd_start < 0) begin
      nbf_log::error("plan: no retirement is due, the watchdog is off or last started by a commit");
      return 32'h3FFF_FFFF;
    end
    if (wd_after_trigger && period < Gap) period = Gap;
    return wd_start + period;
  endfunction

  // The retirement the watchdog rule gives next, with no trigger before it. Retirements that
  // follow a new lock with no trigger between are noted with the set, whose check times them.
  function nbf_line plan_retire_due();
    int index = watchdog_due();
    int lock = enables.size() > 0 && enables[$].enable ? enables[$].index + RelockAt : -1;
    bit from_lock = lock >= 0 && wd_start == lock;
    if (stim.trig_index.size() > 0 && stim.trig_index[$] > wd_start && stim.trig_index[$] < index)
      nbf_log::error(
          $sformatf(
          "plan: retirement due at %0d, but a trigger at %0d comes first", index, stim.trig_index[$]
          ));
    if (lock >= 0 && !wd_after_trigger && lines.size() == enables[$].lines_before
                                                        + enables[$].retire_count) begin
      if (enables[$].retire_count > 0 && enables[$].retire_period != watchdog)
        nbf_log::error("plan: WATCHDOG changed between the retirements after a new lock");
      enables[$].retire_period = watchdog;
      enables[$].retire_count++;
    end
    return plan_retire(index, from_lock);
  endfunction

  function void plan_write(int index, bit [11:0] addr, bit [31:0] data);
    nbf_action_t a;
    a.index = index;
    a.addr  = addr;
    a.data  = data;
    actions.push_back(a);
    if (addr == RegWatchdog) watchdog = int'(data[23:0]);
    if (addr == RegCtrl && data[2]) frame_committed = 1'b0;
  endfunction

  function void plan_frame_commit(int index, nbf_frame f);
    plan_write(index, RegFrameBase, f.base);
    plan_write(index, RegFrameStride, f.stride);
    plan_write(index, RegFrameLines, 32'(f.lines));
    plan_write(index, RegFrameMode, mode_word(f));
    plan_write(index, RegFrameLength, 32'(f.length));
    plan_write(index, RegCtrl, 32'h3);
    plan_commit(f);
  endfunction

  // Expected lines from the model
  function void evaluate();
    // Lines on the same table with the same settings share one decode, which keeps plans of
    // many thousand lines small
    nbf_decoded decoded[string];
    if (!model_only) lead = int'((adc.cycle - lock_cycle) / 2) + 3;
    model.ingest(stim, lead, stuck_run);
    model.relocks.delete();
    // The lock lands 11 periods after the ENABLE write, and no plan puts a channel event
    // near it
    foreach (enables[k])
    if (enables[k].enable) model.relocks.push_back(enables[k].index + RelockAt);
    model.sequence_lines(lines);
    foreach (lines[j]) begin
      nbf_line ln = lines[j];
      string key = $sformatf(
          "%h %0d %0d %0d %0d", ln.table_addr, ln.beams_log2, ln.half, ln.first, ln.width
      );
      nbf_decoded d;
      if (decoded.exists(key)) begin
        d = decoded[key];
      end else begin
        bit [63:0] words[$];
        bit [1:0] resp[$];
        bit [63:0] header = mem.peek(ln.table_addr);
        int count = int'(header[55:43]);
        if (count < 1) count = 1;
        mem.fetch(ln.table_addr, count, words, resp);
        d = new();
        model.decode(words, resp, ln, d);
        decoded[key] = d;
      end
      model.evaluate(ln, d);
      if (verbose)
        nbf_log::info($sformatf(
                      "line %0d: w0 %0d phase %0d skip %0d, beams_log2 %0d half %0d first %0d width %0d, length %0d (%0d), table %0d at 0x%08h with %0d words and %0d segments, flags 0x%04h",
                      ln.line_no,
                      ln.w0,
                      ln.trig_phase,
                      ln.tx_skipped,
                      ln.beams_log2,
                      ln.half,
                      ln.first,
                      ln.width,
                      ln.length,
                      ln.len_eff,
                      ln.table_index,
                      ln.table_addr,
                      d.words,
                      d.segs,
                      ln.exp_flags
                      ));
      ln.deadline = ln.w0 + ln.len_eff + Lag + 64;
      if (j > 0 && lines[j-1].deadline > ln.deadline) ln.deadline = lines[j-1].deadline;
      if (ln.valid && ln.window_end + 520 >= stim.nper)
        nbf_log::error($sformatf(
                       "plan: line %0d ends at index %0d, too close to the end of the plan (%0d)",
                       ln.line_no,
                       ln.window_end,
                       stim.nper
                       ));
    end
    model.share_retired_flags(lines);
    model.share_empty_skips(lines);

    // Lines in flight at a clear must all end before the ingest unlocks
    foreach (enables[k]) begin
      int n = enables[k].lines_before;
      if (!enables[k].enable && n > 0 && lines[n-1].deadline > enables[k].drain_deadline)
        enables[k].drain_deadline = lines[n-1].deadline;
    end
  endfunction

  function void expect_clean();
    foreach (lines[j]) begin
      if (lines[j].exp_flags != 0 || !lines[j].valid)
        nbf_log::error($sformatf(
                       "plan: line %0d was meant to be clean, the model gives flags 0x%04h",
                       lines[j].line_no,
                       lines[j].exp_flags
                       ));
    end
  endfunction

  task run_actions();
    foreach (actions[k]) begin
      adc.wait_index(actions[k].index);
      apb.write(actions[k].addr, actions[k].data);
    end
  endtask

  // Play the plan and wait for every end-of-line beat. Tests that check more after the run
  // pass conclude = 0 and call finish themselves, because finish ends the simulation.
  task run(bit conclude = 1'b1);
    int last_index;
    if (model_only) begin
      write_out();
      return;
    end
    sb.load(lines);
    taus.load(lines);
    sink_open();
    last_index = lines.size() > 0 ? lines[$].deadline : 0;
    if (stim.nper > last_index) last_index = stim.nper;
    adc.start(stim);
    if (limit_cycles < adc.base + 2 * longint'(last_index + 600))
      limit_cycles = adc.base + 2 * longint'(last_index + 600);
    sb.base = adc.base;
    fork
      run_actions();
    join_none
    while (!sb.done() && adc.index() < last_index + 200) @(adc.tick);
    adc.wait_index(adc.index() + drain_periods);
    if (out_file != "") sink_close();
    if (conclude) finish();
  endtask

  function void write_out();
    int fd = $fopen(out_file, "w");
    if (fd == 0) begin
      nbf_log::error($sformatf("cannot write %s", out_file));
      return;
    end
    model.write_lines(fd, lines);
    $fclose(fd);
  endfunction

  function void sink_open();
    if (out_file == "") return;
    sink.fd = $fopen(out_file, "w");
    if (sink.fd == 0) nbf_log::error($sformatf("cannot write %s", out_file));
  endfunction

  function void sink_close();
    if (sink.fd != 0) $fclose(sink.fd);
    sink.fd = 0;
  endfunction

  // Register state for the log of a failing test
  task dump_registers();
    bit [11:0] regs[8] = '{
        RegStatus,
        RegCurrent,
        RegLastStatus,
        RegLastInfo,
        RegCntBase,
        12'(RegCntBase + 4),
        RegErrLogStatus,
        RegIrqStatus
    };
    string names[8] = '{
        "STATUS",
        "CURRENT",
        "LAST_STATUS",
        "LAST_INFO",
        "CNT_LINES",
        "CNT_DAMAGED",
        "ERRLOG_STATUS",
        "IRQ_STATUS"
    };
    string text = "registers:";
    foreach (regs[k]) begin
      bit [31:0] value;
      apb.read(regs[k], value);
      text = {text, $sformatf(" %s=0x%08h", names[k], value)};
    end
    nbf_log::info(text);
  endtask

  task finish(bit dump = 1'b1);
    if (finished) return;
    finished = 1'b1;
    if (!model_only && dump && nbf_log::errors != 0) dump_registers();
    if (!model_only) begin
      sb.final_check();
      taus.final_check();
      if (summary) sb.summary(hangs);
      nbf_log::info($sformatf(
                    "axi: %0d bursts, %0d beats, at most %0d outstanding",
                    mem.bursts,
                    mem.beats_sent,
                    mem.max_outstanding
                    ));
      foreach (lines[j]) begin
        if (verbose && lines[j].valid)
          nbf_log::info($sformatf(
                        "line %0d: table fetched in %0d cycles",
                        lines[j].line_no,
                        mem.fetch_cycles(
                            lines[j].table_addr, lines[j].table_seen.words
                        )
                        ));
      end
    end
    if (nbf_log::errors == 0) begin
      $display("TEST PASSED %s seed %0d", test, seed);
      $finish;
    end else begin
      $display("TEST FAILED %s seed %0d errors %0d", test, seed, nbf_log::errors);
      $fatal(1, "test failed");
    end
  endtask
endclass
