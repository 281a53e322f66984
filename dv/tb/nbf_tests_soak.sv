// Random soak of control events over many lines
class nbf_tests_soak extends nbf_tests_enable;

  typedef enum int {
    SoakNormal,
    SoakEmpty,
    SoakAbort,
    SoakUnready,
    SoakMissing
  } soak_kind_e;

  typedef enum int {
    EventCommit,
    EventTrigger,
    EventRetire,
    EventStop,
    EventIgnored,
    EventCoef
  } soak_event_e;

  typedef struct {
    soak_event_e kind;
    int index;
    int frame;
    bit phase;
    soak_kind_e line_kind;
    // A retirement that certainly comes after its table was rejected
    bit rejected;
  } soak_event_t;

  // A commit lands within this many periods of its planned index, because its nine writes
  // share the bus with the register traffic of the run
  localparam int CommitSlack = 24;
  // Periods kept between a trigger or commit and a retirement, so that their order is certain
  localparam int RetireMargin = 6;

  int lat_min;
  int lat_max;
  int latency_at[$];
  int latency_value[$];
  bit table_ok[bit [31:0]];
  soak_event_t events[$];
  int kind_count[5];
  int register_reads;
  bit soak_running;
  bit [31:0] popped[$];
  int bank_of[int][64];
  int ignored;
  // Percentage of triggers, counted or ignored, that carry the skip qualifier (+SKIPS=p). The
  // draws come from a source of their own, so a seed without skips plans what it always did.
  int skip_percent;
  nbf_rng skip_rng;
  int skips;

  function new(nbf_env env);
    super.new(env);
  endfunction

  virtual task run_extra(string name, output bit found);
    found = 1'b1;
    case (name)
      "soak":  soak();
      default: super.run_extra(name, found);
    endcase
  endtask

  // Fetch bound at the slowest latency of the run, with four discarded bursts ahead
  function int soak_fetch_bound(int words);
    return (words + 2 * lat_max + 4 * 64) / 2 + 60;
  endfunction

  function int soak_ready_from(int from, int words);
    return from + soak_fetch_bound(words) - (Lag - Gap) + 3;
  endfunction

  // Whether a table passes every check under its frame's settings
  function bit table_good(nbf_frame f, int j);
    nbf_line ln = new();
    nbf_decoded d = new();
    bit [63:0] words[$];
    bit [1:0] resp[$];
    bit [31:0] addr = table_addr(f, j);
    int count = int'(env.mem.peek(addr) >> 43) & 16'h1FFF;
    ln.beams_log2 = f.beams_log2;
    ln.half = f.half;
    ln.first = f.first;
    ln.width = f.width;
    if (count < 1) count = 1;
    env.mem.fetch(addr, count, words, resp);
    env.model.decode(words, resp, ln, d);
    return d.flags == 0;
  endfunction

  // One fault in a table: a flipped bit, an error response, a bad unit or a bad CRC word
  function void damage_table(nbf_frame f, int j);
    bit [31:0] base = table_addr(f, j);
    int words = f.tables[j].word_count();
    case (rng.range(
        0, 4
    ))
      0: flip(base, rng.range(0, words - 1), rng.range(0, 63));
      1: env.mem.resp_map[base+32'(8*rng.range(0, words-1))] = rng.chance(50) ? 2'b10 : 2'b11;
      2: env.mem.resp_map[base+32'(8*rng.range(0, words+8))] = rng.chance(50) ? 2'b10 : 2'b11;
      3: flip(base, words - 1, rng.range(0, 63));
      default: begin
        bit [63:0] encoded[$];
        int stored = f.tables[j].stored_beams() * f.tables[j].stored_width();
        env.model.encode(f.tables[j], encoded);
        // The first parameter word of the first stored beam
        encoded[1][18:16] = rng.chance(50) ? 3'd0 : 3'd5;
        if (stored > 1 && rng.chance(50)) begin
          encoded[1][18:16] = 3'd1;
          encoded[stored][12:0] = 13'(TauMax + 1);
        end
        reseal(encoded);
        env.mem.load(base, encoded);
      end
    endcase
  endfunction

  // Tables of up to 560 words, or up to 2,400 in a large frame, which take several bursts
  function nbf_table_spec soak_table(nbf_frame f, bit big);
    int segs = rng.range(0, big ? 300 : 48);
    int start_max = rng.chance(30) ? 200 : 0;
    int limit = big ? 2400 : 560;
    nbf_table_spec t = random_table(f, segs, 200, 7400, 50, start_max);
    while (t.word_count() > limit) begin
      segs = segs / 2;
      t = random_table(f, segs, 200, 7400, 50, start_max);
    end
    return t;
  endfunction

  function void add_event(soak_event_e kind, int index, int frame, bit phase = 1'b0,
                          soak_kind_e line_kind = SoakNormal);
    soak_event_t e;
    e.kind = kind;
    e.index = index;
    e.frame = frame;
    e.phase = phase;
    e.line_kind = line_kind;
    events.push_back(e);
  endfunction

  // A retirement with the latest fetch start of its line's table
  function void add_retire(int index, nbf_frame f, int frame, int tix, int fetch_by);
    add_event(EventRetire, index, frame);
    events[$].rejected = !table_ok[table_addr(f, tix)] &&
        fetch_by + soak_fetch_bound(f.tables[tix].word_count()) + RetireMargin <= index;
  endfunction

  function int clamp_length(int length);
    return length < 1 ? 1 : length > MaxLen ? MaxLen : length;
  endfunction

  // Read latency changes at planned indices
  task soak_latency();
    foreach (latency_at[k]) begin
      env.adc.wait_index(latency_at[k]);
      env.mem.latency = latency_value[k];
      if (env.verbose) nbf_log::info($sformatf("soak: read latency %0d", latency_value[k]));
    end
  endtask

  // Status reads, interrupt clears and counter reads while the lines run. CNT_LINES must lie
  // between the end-of-line beats taken before the access and those taken by its end.
  task soak_registers();
    nbf_rng reg_rng = new(longint'(env.seed) + 7);
    while (soak_running) begin
      bit [31:0] value;
      int beats_before;
      repeat (reg_rng.range(60, 900)) @(env.ctl.cb);
      if (!soak_running) break;
      register_reads++;
      case (reg_rng.range(
          0, 9
      ))
        0: begin
          env.apb.read(RegStatus, value);
          if (!value[0]) nbf_log::error($sformatf("soak: STATUS 0x%08h without LOCKED", value));
        end
        1: env.apb.read(RegIrqStatus, value);
        2: env.apb.write(RegIrqStatus, 32'(reg_rng.range(0, 127)));
        3: env.apb.write(RegIrqEnable, 32'(reg_rng.range(0, 127)));
        4: env.apb.read(RegLastStatus, value);
        5: env.apb.read(RegCurrent, value);
        6: begin
          env.apb.read(RegErrLogPop, value);
          if (value[31]) popped.push_back(value);
        end
        7: env.apb.read(RegErrLogStatus, value);
        8: env.apb.read(12'(RegLastSatLo + 12'(4 * reg_rng.range(0, 7))), value);
        default: begin
          beats_before = env.sb.eol_beats;
          env.apb.read(RegCntBase, value);
          if (int'(value) < beats_before - 4 || int'(value) > env.sb.eol_beats)
            nbf_log::error($sformatf(
                           "soak: CNT_LINES %0d with %0d end-of-line beats before the read and %0d after",
                           value,
                           beats_before,
                           env.sb.eol_beats
                           ));
        end
      endcase
    end
  endtask

  // Counters against the end-of-line beats seen, then a clear of every interrupt bit
  task soak_counters();
    int lines_seen = 0;
    int damaged = 0;
    int per_flag[14];
    bit [31:0] value;
    foreach (per_flag[f]) per_flag[f] = 0;
    foreach (env.lines[j]) begin
      if (!env.lines[j].eol_seen) continue;
      lines_seen++;
      if (env.lines[j].seen_flags != 0) damaged++;
      for (int f = 0; f < 14; f++) if (env.lines[j].seen_flags[f]) per_flag[f]++;
    end
    env.apb.check(RegCntBase, 32'(lines_seen));
    env.apb.check(12'(RegCntBase + 4), 32'(damaged));
    for (int f = 0; f < 14; f++) env.apb.check(12'(RegCntBase + 8 + 4 * f), 32'(per_flag[f]));
    // The last end-of-line beat and the error log entries popped during the run
    for (int j = env.lines.size() - 1; j >= 0; j--) begin
      nbf_line ln = env.lines[j];
      if (!ln.eol_seen) continue;
      env.apb.check(RegLastStatus, {ln.seen_flags, 16'(ln.line_no)});
      env.apb.check(RegLastInfo, 32'(ln.beats_seen));
      break;
    end
    begin
      int last_no = -1;
      foreach (popped[i]) begin
        int no = int'(popped[i][15:0]);
        bit [15:0] flags = {2'd0, popped[i][29:16]};
        if (no <= last_no || no >= env.lines.size() || !env.lines[no].eol_seen
            || env.lines[no].seen_flags != flags)
          nbf_log::error($sformatf(
                         "soak: error log entry 0x%08h does not follow line %0d or match its end-of-line beat",
                         popped[i],
                         last_no
                         ));
        last_no = no;
      end
    end
    env.apb.write(RegIrqStatus, 32'h7F);
    env.apb.check(RegIrqStatus, 32'h0);
    env.apb.read(RegStatus, value);
    if (value[2]) nbf_log::error($sformatf("soak: STATUS 0x%08h still BUSY after the run", value));
  endtask

  // Random frames, table faults, error responses, latency changes, early and missing
  // triggers, commits with new modes and channel masks, channel saturation, dead and
  // misaligned channels, stream stalls and slow phases, and register traffic, all at once.
  // Every trigger is placed so that whether its table is in time is certain, because the
  // model does not time the fetch, and no trigger or commit comes near a retirement.
  task soak();
    int nlines = NCH >= 64 ? 40 : 150;
    int max_beams_log2 = NBEAM >= 4 ? 2 : NBEAM >= 2 ? 1 : 0;
    int wd;
    int nframes;
    nbf_frame frames[$];
    int lines_in[$];
    int tix;
    int w = -1;
    bit w_phase;
    int prev_len = 0;
    int bound;
    int prev_bound;
    bit prev_in_time;
    int wd_lo;
    int wd_hi;
    int last_end = 0;
    int nper;
    int exposed = 0;
    int windows;
    int damaged_tables = 0;
    int damage_percent = 20;
    int max_windows = 5;
    int steps = 0;

    void'($value$plusargs("LINES=%d", nlines));
    void'($value$plusargs("DAMAGE=%d", damage_percent));
    void'($value$plusargs("WINDOWS=%d", max_windows));
    env.model.exact_flags = 16'((1 << FlagAborted) | (1 << FlagChannelSat) | (1 << FlagOutputSat));

    // Settings of the run
    lat_min = rng.range(16, 64);
    lat_max = lat_min + rng.range(0, 96);
    env.mem.latency = rng.range(lat_min, lat_max);
    env.mem.arready_percent = rng.chance(70) ? 100 : 70;
    env.out_shift = rng.range(3, 5);
    env.stuck_run = rng.range(48, 256);
    case (rng.range(
        0, 2
    ))
      0: wd = 0;
      1: wd = rng.range(40, 300);
      default: wd = rng.range(300, 3000);
    endcase
    if (rng.chance(70)) lagrange_bank(rng.range(0, 40));
    case (rng.range(
        0, 4
    ))
      0, 1: env.sink.mode = ReadyAlways;
      2, 3: begin
        env.sink.mode = ReadyRandom;
        env.sink.ready_percent = rng.range(75, 95);
      end
      default: env.sink.mode = ReadyStalls;
    endcase

    // Frames of two to six tables, which wrap, and one fault in about one table in five
    nframes = rng.range(3, 5);
    for (int k = 0; k < nframes; k++) begin
      int width = 2 * rng.range(8, NCH / 2);
      int roll = rng.range(0, 99);
      int length = rng.range(200, 1500);
      int ntables = rng.range(2, 6);
      bit big = rng.chance(25);
      nbf_frame f;
      if (roll < 10) length = rng.range(1, 40);
      else if (roll < 30) length = rng.range(40, 200);
      f = new_frame(rng.range(0, max_beams_log2), rng.range(0, 1) == 1, 0, width, length);
      f.first = rng.range(0, NCH - width);
      for (int j = 0; j < ntables; j++) f.tables.push_back(soak_table(f, big));
      env.place_frame(f);
      for (int j = 0; j < ntables; j++) begin
        if (rng.chance(damage_percent)) begin
          damage_table(f, j);
          damaged_tables++;
        end
      end
      for (int j = 0; j < ntables; j++) table_ok[table_addr(f, j)] = table_good(f, j);
      frames.push_back(f);
      lines_in.push_back(
          k == nframes - 1 ? nlines - (nframes - 1) * (nlines / nframes) : nlines / nframes);
    end

    // Every line must find a trigger in time between two retirements, so the watchdog is
    // kept longer than the slowest fetch of the run past the lag
    begin
      int max_words = 0;
      int shortest;
      foreach (frames[k])
      foreach (frames[k].tables[j])
      if (frames[k].tables[j].word_count() > max_words)
        max_words = frames[k].tables[j].word_count();
      shortest = soak_fetch_bound(max_words) - (Lag - Gap) + 3 + 2 * RetireMargin + CommitSlack + 8;
      if (wd > 0 && wd < shortest) wd = shortest;
      env.watchdog = wd;
    end

    // Schedule. bound is the latest start of the next line's fetch, prev_bound the same for
    // the line before, and wd_lo .. wd_hi the last restart of the watchdog.
    add_event(EventCommit, 20, 0);
    tix = 0;
    bound = 20 + CommitSlack;
    prev_bound = bound;
    prev_in_time = 1'b0;
    wd_lo = 20;
    wd_hi = 20 + CommitSlack;
    foreach (frames[k]) begin
      nbf_frame f = frames[k];
      if (k > 0) begin
        int commit_at = w + Lag - Gap + 8;
        // A new coefficient bank is written to the shadow soon after the last trigger and
        // committed with the frame, so the first line of the frame swaps it in
        if (rng.chance(30)) add_event(EventCoef, w + 20, k);
        // Retirements due before the commit go first, and none may fall beside it
        while (wd > 0 && wd_lo + wd <= commit_at + CommitSlack + RetireMargin) begin
          if (++steps > 100_000) begin
            nbf_log::error("soak: commit placement does not converge");
            return;
          end
          if (wd_hi + wd + RetireMargin < commit_at) begin
            add_retire(wd_lo + wd, frames[k-1], k - 1, tix, bound);
            tix = (tix + 1) % frames[k-1].tables.size();
            wd_lo += wd;
            wd_hi += wd;
            bound = max2(bound, wd_hi + 1);
          end else begin
            commit_at = wd_hi + wd + RetireMargin + 1;
          end
        end
        // Sometimes the frame is stopped first, and triggers while no frame is active are
        // ignored. The watchdog does not count then and restarts at the commit.
        if (rng.chance(30)) begin
          int stop_at = commit_at;
          int quiet = stop_at + CommitSlack + RetireMargin;
          add_event(EventStop, stop_at, k - 1);
          commit_at = quiet + rng.range(40, 400);
          for (int n = rng.range(1, 3); n > 0; n--) begin
            quiet += rng.range(2, max2(2, (commit_at - RetireMargin - quiet) / n));
            if (quiet < commit_at - RetireMargin)
              add_event(EventIgnored, quiet, k - 1, rng.range(0, 1));
          end
        end
        add_event(EventCommit, commit_at, k);
        tix = 0;
        bound = commit_at + CommitSlack;
        prev_in_time = 1'b0;
        wd_lo = commit_at;
        wd_hi = commit_at + CommitSlack;
      end

      for (int j = 0; j < lines_in[k]; j++) begin
        int roll = rng.range(0, 99);
        soak_kind_e kind = SoakNormal;
        bit phase = rng.range(0, 1) == 1;
        int offset = rng.range(0, 60);
        int missing_gap = wd > 0 ? rng.range(wd, 3 * wd) : rng.range(200, 2000);
        int forced_at = -1;
        int abort_share = rng.range(0, 100);
        int at;
        int words;
        bit good;
        bit first_of_frame = k > 0 && j == 0;
        int len = clamp_length(f.length);

        if (w < 0) begin
          kind = SoakNormal;
        end else if (roll < 8 && !first_of_frame) begin
          kind = SoakEmpty;
        end else if (roll < 20) begin
          kind = SoakAbort;
        end else if (roll < 27 && !first_of_frame) begin
          kind = SoakUnready;
        end else if (roll < 37) begin
          kind = SoakMissing;
        end

        // Place the trigger, letting retirements that come first take their table indices
        forever begin
          int in_time;
          if (++steps > 100_000) begin
            nbf_log::error("soak: trigger placement does not converge");
            return;
          end
          words = f.tables[tix].word_count();
          good = table_ok[table_addr(f, tix)];
          in_time = soak_ready_from(bound, words);
          at = -1;
          case (kind)
            SoakEmpty: begin
              int d = rng.range(1, Gap);
              if (w + d >= soak_ready_from(max2(prev_bound, w + d), words)) begin
                at = w + d;
                if (d == 1) phase = w_phase;
              end
            end
            SoakAbort: begin
              // Retirements may come between the line and the trigger that cuts it
              int early = max2(max2(in_time, w + Gap + 1), forced_at);
              int late = w + prev_len + Gap - 1;
              if (first_of_frame) early = max2(early, wd_hi + 8);
              if (early <= late) at = early + (late - early) * abort_share / 100;
            end
            SoakUnready: begin
              int late = w + (words + lat_min - 40) / 2;
              if (wd > 0 && late > wd_lo + wd - RetireMargin - 1)
                late = wd_lo + wd - RetireMargin - 1;
              if (prev_in_time && good && late >= w + Gap + 1) at = rng.range(w + Gap + 1, late);
            end
            SoakMissing: at = max2(w + prev_len + Gap + missing_gap, in_time);
            default: ;
          endcase
          if (at < 0) begin
            kind = SoakNormal;
            at   = w < 0 ? max2(52, in_time) : max2(w + prev_len + Gap + offset, in_time);
          end
          if (first_of_frame) at = max2(at, wd_hi + 8);
          if (kind == SoakNormal || kind == SoakMissing) at = max2(at, forced_at);

          // A retirement due before the trigger takes this line's table, so it is planned and
          // the trigger placed again. One beside the trigger moves the trigger after it.
          if (wd == 0 || wd_lo + wd > at + RetireMargin) break;
          if (wd_hi + wd + RetireMargin < at) begin
            add_retire(wd_lo + wd, f, k, tix, bound);
            tix = (tix + 1) % f.tables.size();
            wd_lo += wd;
            wd_hi += wd;
            bound = max2(bound, wd_hi + 1);
            prev_bound = bound;
            prev_in_time = 1'b0;
            forced_at = at;
          end else begin
            forced_at = wd_hi + wd + RetireMargin + 1;
          end
          if (kind != SoakMissing && kind != SoakAbort) kind = SoakNormal;
        end

        add_event(EventTrigger, at, k, phase, kind);
        kind_count[int'(kind)]++;
        tix = (tix + 1) % f.tables.size();
        if (kind == SoakEmpty) bound = max2(prev_bound, at);
        prev_bound = bound;
        bound = max2(at + Lag - Gap, bound);
        prev_in_time = good && kind != SoakUnready;
        prev_len = len;
        w = at;
        w_phase = phase;
        wd_lo = at;
        wd_hi = at;
        if (at + len + Lag > last_end) last_end = at + len + Lag;
      end
    end
    // The stop ends the frame before the watchdog runs out again
    add_event(EventStop, w + 20, nframes - 1);
    nper = last_end + 1500;

    // Read latency changes and stream windows
    for (int k = rng.range(0, 4); k > 0; k--) begin
      latency_at.push_back(rng.range(0, last_end));
      latency_value.push_back(rng.range(lat_min, lat_max));
    end
    latency_at.sort();
    windows = rng.range(1, max_windows);
    for (int k = 0; k < windows; k++) begin
      int a = rng.range(200, last_end);
      bit stall = rng.chance(50);
      env.sink.window_first.push_back(a);
      env.sink.window_last.push_back(a + (stall ? rng.range(20, 2500) : rng.range(100, 3000)));
      env.sink.window_percent.push_back(stall ? 0 : rng.range(10, 50));
    end

    // Registers and the lock. The first commit is planned at index 20, so that the watchdog
    // starts inside the plan.
    env.stim = new(nper);
    env.write_common();
    if (!identity_bank()) begin
      env.write_coefs(env.coef);
      env.write_ctrl(0, 0, 1);
    end
    env.enable_and_lock();
    env.stim.fill_noise(rng, 5000);

    // Replay the schedule into the plan
    foreach (events[i]) begin
      soak_event_t e = events[i];
      case (e.kind)
        EventCommit: begin
          if (e.frame > 0 && rng.chance(50)) begin
            bit [63:0] enable = '1;
            int roll = rng.range(0, 99);
            if (roll < 10) begin
              for (
                  int c = frames[e.frame].first;
                  c < frames[e.frame].first + frames[e.frame].width;
                  c++
              )
              enable[c] = 1'b0;
            end else begin
              for (int n = rng.range(1, 8); n > 0; n--) enable[rng.range(0, NCH-1)] = 1'b0;
            end
            env.ch_enable = enable;
            env.out_shift = rng.range(3, 5);
            env.plan_write(e.index, RegChEnableLo, enable[31:0]);
            env.plan_write(e.index, RegChEnableHi, enable[63:32]);
            env.plan_write(e.index, RegOutShift, 32'(env.out_shift));
          end
          if (bank_of.exists(e.frame)) begin
            nbf_frame f = frames[e.frame];
            env.coef = bank_of[e.frame];
            env.plan_write(e.index, RegFrameBase, f.base);
            env.plan_write(e.index, RegFrameStride, f.stride);
            env.plan_write(e.index, RegFrameLines, 32'(f.lines));
            env.plan_write(e.index, RegFrameMode, env.mode_word(f));
            env.plan_write(e.index, RegFrameLength, 32'(f.length));
            env.plan_write(e.index, RegCtrl, 32'hB);
            env.plan_commit(f);
          end else begin
            env.plan_frame_commit(e.index, frames[e.frame]);
          end
        end
        EventTrigger: begin
          nbf_line ln = env.plan_trigger(e.index, e.phase, soak_skip());
          if (e.line_kind == SoakUnready) ln.table_not_ready = 1'b1;
        end
        EventRetire: begin
          nbf_line ln = env.plan_retire(e.index);
          ln.table_rejected = e.rejected;
        end
        EventCoef: begin
          int kept[64] = env.coef;
          lagrange_bank(rng.range(0, 200));
          bank_of[e.frame] = env.coef;
          env.coef = kept;
          for (int t = 0; t < 64; t++)
          env.plan_write(e.index, 12'(RegCoefBase + 4 * t), {18'd0, 14'(bank_of[e.frame][t])});
        end
        EventIgnored: begin
          env.stim.add_trigger(e.index, e.phase, soak_skip());
          ignored++;
        end
        default: env.plan_write(e.index, RegCtrl, 32'h5);
      endcase
    end

    soak_adc(nper);
    env.evaluate();

    // What the schedule promised
    foreach (env.lines[j]) begin
      nbf_line ln = env.lines[j];
      if (ln.table_not_ready && !ln.exp_flags[FlagNotReady])
        nbf_log::error($sformatf("soak: line %0d planned late, flags 0x%04h", j, ln.exp_flags));
    end
    exposed = soak_exposure();
    if ($test$plusargs("PLANT")) plant_mismatch();
    nbf_log::info($sformatf(
                  "soak: %0d frames, %0d ignored triggers, %0d lines (%0d normal, %0d emptying, %0d aborting, %0d late, %0d after a gap, %0d retired, %0d of them checked for table flags), %0d damaged tables, watchdog %0d, latency %0d to %0d with %0d changes, %0d stream windows, %0d lines exposed to backpressure, %0d triggers with the skip qualifier",
                  nframes,
                  ignored,
                  env.lines.size(),
                  kind_count[0],
                  kind_count[1],
                  kind_count[2],
                  kind_count[3],
                  kind_count[4],
                  count_retired(),
                  count_rejected(),
                  damaged_tables,
                  wd,
                  lat_min,
                  lat_max,
                  latency_at.size(),
                  windows,
                  exposed,
                  skips
                  ));

    soak_running = 1'b1;
    fork
      soak_latency();
      soak_registers();
    join_none
    env.run(1'b0);
    soak_running = 1'b0;
    if (!env.model_only) begin
      env.sb.check_merged();
      soak_counters();
      soak_summary();
    end
    env.finish();
  endtask

  // Skip qualifier of the next trigger
  function nbf_skip_e soak_skip();
    if (skip_rng == null) begin
      if (!$value$plusargs("SKIPS=%d", skip_percent)) skip_percent = 0;
      skip_rng = new(longint'(env.seed) + 7);
    end
    if (skip_percent == 0 || !skip_rng.chance(skip_percent)) return SkipNone;
    skips++;
    return skip_rng.chance(70) ? SkipWith : SkipOther;
  endfunction

  // Retired lines whose table flags are checked exactly
  function int count_rejected();
    int n = 0;
    foreach (env.lines[j])
    if (env.lines[j].retired && (env.lines[j].exp_flags & 16'h0007) != 0) n++;
    return n;
  endfunction

  function int count_retired();
    int n = 0;
    foreach (env.lines[j]) if (env.lines[j].retired) n++;
    return n;
  endfunction

  // Saturating bursts, dead channels beside them on the same lines and misaligned valids
  function void soak_adc(int nper);
    int sat_channels[$];
    int count = rng.range(1, 8);
    nbf_line triggered[$];
    foreach (env.lines[j]) if (!env.lines[j].retired) triggered.push_back(env.lines[j]);
    while (sat_channels.size() < count) begin
      int c = rng.range(0, NCH - 1);
      bit taken = 1'b0;
      foreach (sat_channels[i]) if (sat_channels[i] == c) taken = 1'b1;
      if (!taken) sat_channels.push_back(c);
    end
    foreach (sat_channels[i]) begin
      for (int b = 0; b < nper / (3000 * count) + 1; b++) begin
        int first = rng.range(0, nper - 500);
        int len = rng.chance(60) ? rng.range(1, 40) : rng.range(100, 400);
        saturating_burst(sat_channels[i], first, first + len - 1, rng.range(0, 3));
      end
    end

    // A dead channel and a saturating one in the aperture of the same line
    for (int n = rng.range(1, 3); n > 0; n--) begin
      nbf_line ln = triggered[rng.range(0, triggered.size()-1)];
      int dead = ln.first + rng.range(0, ln.width - 1);
      int clipped = ln.first + rng.range(0, ln.width - 1);
      int first = ln.w0 + rng.range(-600, 300);
      int last = first + env.stuck_run + rng.range(10, 2000);
      if (first < 0) first = 0;
      if (last > nper - 1) last = nper - 1;
      env.stim.set_stuck(dead, first, last, rng.range(-4000, 4000));
      if (clipped != dead) begin
        int at = rng.range(first, last);
        int stop = at + rng.range(1, 200) < nper ? at + rng.range(1, 200) : nper - 1;
        saturating_burst(clipped, at, stop, rng.range(0, 3));
      end
    end

    // Valids off phase, missing or doubled for a few periods
    for (int n = rng.range(0, 4); n > 0; n--) begin
      int at = rng.range(0, nper - 10);
      env.stim.set_valid(rng.range(0, NCH - 1), at, at + rng.range(0, 2), nbf_valid_e'(rng.range(
                         1, 3)));
    end
  endfunction

  // Lines whose data or record can meet a full output FIFO or waiting records. A stream
  // window reaches every line whose output or record falls in it or in the drain after it,
  // and a burst of end-of-line beats reaches the next line that has data when the beats
  // cannot all leave before its first output. Those lines may be truncated and merged.
  function int soak_exposure();
    int exposed = 0;
    int prev_data = -1;
    foreach (env.sink.window_first[k]) begin
      int a = env.sink.window_first[k];
      int b = env.sink.window_last[k];
      int crossing = 0;
      int drain;
      foreach (env.lines[j]) if (env.lines[j].deadline >= a && env.lines[j].w0 <= b) crossing++;
      drain = 400 + 2 * crossing;
      foreach (env.lines[j]) begin
        nbf_line ln = env.lines[j];
        if (ln.deadline >= a - 2 && ln.w0 <= b + drain) ln.merge_ok = 1'b1;
      end
    end
    foreach (env.lines[j]) begin
      nbf_line ln = env.lines[j];
      if (!ln.valid) continue;
      if (prev_data >= 0) begin
        nbf_line p = env.lines[prev_data];
        int room = ln.w0 - (p.w0 + p.len_eff);
        if (j - prev_data + 4 >= room)
          for (int k = prev_data; k <= j; k++) env.lines[k].merge_ok = 1'b1;
      end
      prev_data = j;
    end
    foreach (env.lines[j]) begin
      if (!env.lines[j].merge_ok) continue;
      exposed++;
      if (env.lines[j].valid) env.lines[j].dont_care[FlagTruncated] = 1'b1;
    end
    return exposed;
  endfunction

  // Counts of the run
  function void soak_summary();
    int truncated = 0;
    int damaged = 0;
    int clean = 0;
    int exact = 0;
    int per_flag[13];
    string text;
    foreach (per_flag[f]) per_flag[f] = 0;
    foreach (env.lines[j]) begin
      nbf_line ln = env.lines[j];
      if (ln.seen_flags[FlagTruncated]) truncated++;
      if (ln.seen_flags != 0) damaged++;
      if (ln.exp_flags == 0) begin
        clean++;
        if (ln.eol_seen && ln.seen_flags == 0 && ln.mismatches == 0 && ln.beats_seen == ln.len_eff)
          exact++;
      end
      for (int f = 0; f < 13; f++) if (ln.seen_flags[f]) per_flag[f]++;
    end
    $display(
        "SOAK test=%s seed=%0d lines=%0d damaged=%0d clean=%0d exact=%0d beats=%0d truncated=%0d merged_runs=%0d register_accesses=%0d log_pops=%0d hangs=%0d late=%0d",
        nbf_log::test, nbf_log::seed, env.lines.size(), damaged, clean, exact, env.sb.compared,
        truncated, env.sb.merged_runs, register_reads, popped.size(), env.hangs,
        int'(env.sb.deadline_reported));
    text = $sformatf("FLAGS test=%s seed=%0d", nbf_log::test, nbf_log::seed);
    foreach (per_flag[f]) text = {text, $sformatf(" %0d", per_flag[f])};
    $display("%s", text);
  endfunction
endclass
