// Fault campaign and field fault tests at the top level
class nbf_tests_faults extends nbf_tests_reset;

  typedef enum int {
    TriggerNormal,
    TriggerEmpty,
    TriggerAbort,
    TriggerUnready
  } trigger_kind_e;

  function new(nbf_env env);
    super.new(env);
  endfunction

  virtual task run_extra(string name, output bit found);
    found = 1'b1;
    case (name)
      "fault_campaign": fault_campaign();
      "table_stream_2600": table_stream_2600();
      "midline_misaligned": midline_misaligned();
      "skin_clip": skin_clip();
      "long_stall_48k": long_stall_48k();
      "sat_bursts": sat_bursts();
      "window_edges": window_edges();
      "stall_merge_mix": stall_merge_mix();
      default: super.run_extra(name, found);
    endcase
  endtask

  // Fetch timing bounds
  // A fetch may sit behind the four discarded bursts of a cancelled one, so the bound carries
  // 256 beats on top of the table and two read latencies.
  function int fetch_bound(int words);
    return (words + 2 * env.mem.latency + 4 * 64) / 2 + 48;
  endfunction

  function int ready_from(int from, int words);
    return from + fetch_bound(words) - (Lag - Gap) + 3;
  endfunction

  function int max2(int a, int b);
    return a > b ? a : b;
  endfunction

  function nbf_table_spec campaign_table(nbf_frame f);
    int segs = rng.range(0, 48);
    int start_max = rng.chance(30) ? 200 : 0;
    nbf_table_spec t = random_table(f, segs, 200, 7400, 50, start_max);
    while (t.word_count() > 560) begin
      segs = segs / 2;
      t = random_table(f, segs, 200, 7400, 50, start_max);
    end
    return t;
  endfunction

  function void saturating_burst(int c, int first, int last, int kind);
    case (kind)
      0: env.stim.set_stuck(c, first, last, 8191);
      1: env.stim.set_stuck(c, first, last, -8192);
      2: env.stim.set_saturating(c, first, last);
      default: env.stim.set_overrange(c, first, last);
    endcase
  endfunction

  // Random frames with one table word in 1,000 corrupted, saturating bursts on up to 8
  // channels and early triggers. Every trigger time is placed so that the model knows
  // whether its table is in time, because the block's fetch timing is not modelled.
  task fault_campaign();
    int nlines = NCH >= 64 ? 40 : 100;
    int corrupt_rate = 1000;
    int max_beams_log2 = NBEAM >= 4 ? 2 : NBEAM >= 2 ? 1 : 0;
    int nframes;
    nbf_frame frames[$];
    int lines_in[$];
    int commit_at[$];
    bit [31:0] corrupt_addr[$];
    int corrupt_bit[$];
    bit bad_at[bit [31:0]];
    int total_words = 0;
    int frame_of[$];
    int w0_of[$];
    bit phase_of[$];
    trigger_kind_e kind_of[$];
    int kinds[4] = '{0, 0, 0, 0};
    int w = 0;
    int bound = 0;
    int prev_bound = 0;
    int prev_len = 0;
    bit prev_in_time = 1'b0;
    int last_end = 0;
    int nper;
    int sat_channels[$];

    void'($value$plusargs("LINES=%d", nlines));
    void'($value$plusargs("CORRUPT_RATE=%d", corrupt_rate));
    env.summary = 1'b1;
    env.model.exact_flags = 16'((1 << FlagAborted) | (1 << FlagChannelSat) | (1 << FlagOutputSat));
    env.mem.latency = rng.range(16, 96);
    env.out_shift = rng.range(3, 5);
    env.stuck_run = rng.range(48, 256);
    if (rng.chance(70)) lagrange_bank(rng.range(0, 40));

    // Frames, one table per line
    nframes = rng.range(2, 4);
    for (int k = 0; k < nframes; k++) begin
      int width = 2 * rng.range(8, NCH / 2);
      int roll = rng.range(0, 99);
      int length = rng.range(200, 1500);
      int count = k == nframes - 1 ? nlines - (nframes - 1) * (nlines / nframes) : nlines / nframes;
      nbf_frame f;
      if (roll < 10) length = rng.range(1, 40);
      else if (roll < 30) length = rng.range(40, 200);
      f = new_frame(rng.range(0, max_beams_log2), rng.range(0, 1) == 1, 0, width, length);
      f.first = rng.range(0, NCH - width);
      for (int j = 0; j < count; j++) f.tables.push_back(campaign_table(f));
      env.place_frame(f);
      frames.push_back(f);
      lines_in.push_back(count);
    end

    // Corrupted words, one in 1,000 unless a run asks for more
    foreach (frames[k]) begin
      foreach (frames[k].tables[j]) begin
        bit [31:0] addr = frames[k].base + frames[k].stride * 32'(j);
        int words = frames[k].tables[j].word_count();
        total_words += words;
        for (int i = 0; i < words; i++) begin
          if (rng.range(0, corrupt_rate - 1) == 0) begin
            corrupt_addr.push_back(addr + 32'(8 * i));
            corrupt_bit.push_back(rng.range(0, 63));
            bad_at[addr] = 1'b1;
          end
        end
      end
    end

    // Trigger schedule
    // bound is the latest start of the next line's fetch if the line before keeps its output,
    // and prev_bound the same for the line before, which an empty line hands on.
    foreach (frames[k]) begin
      nbf_frame f = frames[k];
      if (k > 0) begin
        commit_at.push_back(w + Lag - Gap + 8);
        bound = commit_at[k] + 12;
      end else begin
        commit_at.push_back(-1);
      end
      for (int j = 0; j < lines_in[k]; j++) begin
        int words = f.tables[j].word_count();
        bit good = !bad_at.exists(f.base + f.stride * 32'(j));
        int in_time = ready_from(bound, words);
        int roll = rng.range(0, 99);
        trigger_kind_e kind = TriggerNormal;
        int at;
        bit phase = rng.range(0, 1) == 1;

        if (w0_of.size() == 0) at = max2(40, in_time);
        else at = max2(w + prev_len + Gap + rng.range(0, 60), in_time);
        if (k > 0 && j == 0) at = max2(at, commit_at[k] + 20);

        if (w0_of.size() > 0 && k > 0 && j == 0) begin
          // First line of a frame may cut the last line of the one before
          int early = max2(in_time, commit_at[k] + 20);
          if (roll < 25 && early < w + prev_len + Gap) begin
            kind = TriggerAbort;
            at   = early;
          end
        end else if (w0_of.size() > 0) begin
          if (roll < 8) begin
            int d = rng.range(1, Gap);
            if (w + d >= ready_from(max2(prev_bound, w + d), words)) begin
              kind = TriggerEmpty;
              at   = w + d;
              if (d == 1) phase = phase_of[$];
            end
          end else if (roll < 14 && prev_in_time && good && words + env.mem.latency >= 110) begin
            kind = TriggerUnready;
            at   = w + rng.range(Gap + 1, (words + env.mem.latency - 40) / 2);
          end else if (roll < 24) begin
            if (in_time < w + prev_len + Gap) begin
              kind = TriggerAbort;
              at   = rng.range(max2(in_time, w + Gap + 1), w + prev_len + Gap - 1);
            end
          end
        end

        // Bounds for the next line
        if (kind == TriggerEmpty) bound = max2(prev_bound, at);
        prev_bound = bound;
        bound = max2(at + Lag - Gap, bound);
        prev_in_time = good && kind != TriggerUnready;
        prev_len = f.length;
        w = at;
        frame_of.push_back(k);
        w0_of.push_back(at);
        phase_of.push_back(phase);
        kind_of.push_back(kind);
        kinds[int'(kind)]++;
        last_end = at + f.length + Lag;
      end
    end

    // The words are corrupted before the first commit starts a fetch, so setup() is not used
    // here because it would place the first frame again
    nper = last_end + 1200;
    foreach (corrupt_addr[i]) env.mem.mem[corrupt_addr[i]>>3] ^= 64'd1 << corrupt_bit[i];
    env.stim = new(nper);
    env.write_common();
    if (!identity_bank()) begin
      env.write_coefs(env.coef);
      env.write_ctrl(0, 0, 1);
    end
    env.write_frame(frames[0]);
    env.write_ctrl(1);
    env.plan_commit(frames[0]);
    env.enable_and_lock();
    env.stim.fill_noise(rng, 5000);

    // Saturating bursts
    begin
      int count = rng.range(1, 8);
      while (sat_channels.size() < count) begin
        int c = rng.range(0, NCH - 1);
        bit taken = 1'b0;
        foreach (sat_channels[i]) if (sat_channels[i] == c) taken = 1'b1;
        if (!taken) sat_channels.push_back(c);
      end
      // About one burst per 4,000 sample periods, so that most lines stay clean
      foreach (sat_channels[i]) begin
        for (int b = 0; b < nper / (4000 * count) + 1; b++) begin
          int first = rng.range(0, nper - 500);
          int len = rng.chance(60) ? rng.range(1, 40) : rng.range(100, 400);
          saturating_burst(sat_channels[i], first, first + len - 1, rng.range(0, 3));
        end
      end
    end

    // Commits and triggers in index order
    foreach (w0_of[i]) begin
      nbf_line ln;
      if (i > 0 && frame_of[i] != frame_of[i-1])
        env.plan_frame_commit(commit_at[frame_of[i]], frames[frame_of[i]]);
      ln = env.plan_trigger(w0_of[i], phase_of[i]);
      if (kind_of[i] == TriggerUnready) ln.table_not_ready = 1'b1;
    end
    env.evaluate();

    foreach (w0_of[i]) begin
      bit [15:0] flags = env.lines[i].exp_flags;
      if (kind_of[i] == TriggerUnready && !flags[FlagNotReady])
        nbf_log::error($sformatf("fault_campaign: line %0d planned late, flags 0x%04h", i, flags));
      if (kind_of[i] == TriggerEmpty && !env.lines[i-1].empty)
        nbf_log::error($sformatf("fault_campaign: line %0d planned empty is not", i - 1));
    end
    if ($test$plusargs("PLANT")) plant_mismatch();
    nbf_log::info($sformatf(
                  "fault_campaign: %0d frames, %0d lines (%0d normal, %0d emptying, %0d aborting, %0d late), %0d of %0d table words corrupted in %0d tables, bursts on %0d channels, stuck run %0d, latency %0d",
                  nframes,
                  w0_of.size(),
                  kinds[0],
                  kinds[1],
                  kinds[2],
                  kinds[3],
                  corrupt_addr.size(),
                  total_words,
                  bad_at.num(),
                  sat_channels.size(),
                  env.stuck_run,
                  env.mem.latency
                  ));
    env.run();
  endtask

  // Wrong expectations for one clean beat and one damaged line, which the run must report as
  // two mismatches. The campaign runner uses this to show that the scoreboard checks.
  function void plant_mismatch();
    bit beat_done = 1'b0;
    bit flag_done = 1'b0;
    foreach (env.lines[j]) begin
      nbf_line ln = env.lines[j];
      if (!beat_done && ln.exp_flags == 0 && ln.check_data && ln.exp_data.size() > 0) begin
        ln.exp_data[ln.exp_data.size()/2][0] ^= 1'b1;
        beat_done = 1'b1;
        nbf_log::info($sformatf("planted: beat %0d of line %0d", ln.exp_data.size() / 2, j));
      end else if (!flag_done && ln.exp_flags != 0) begin
        for (int f = 15; f >= 0; f--) begin
          if (ln.exp_flags[f] && !ln.dont_care[f]) begin
            ln.exp_flags[f] = 1'b0;
            flag_done = 1'b1;
            nbf_log::info($sformatf("planted: flag %0d of line %0d", f, j));
            break;
          end
        end
      end
    end
  endfunction

  // Largest tables at a trigger period of 2,600 with one early trigger
  task table_stream_2600();
    int period = 2600;
    int len = 2000;
    int early = 1500;
    int nlines = 7;
    int hit = 3;
    int w0;
    nbf_frame f;
    if (!require(64, 4)) return;
    f = new_frame(2, 1'b0, 0, 64, len);
    for (int k = 0; k < nlines; k++) f.tables.push_back(random_table(f, 512, 1500, 6000, 50));
    if (f.tables[0].word_count() != 4866)
      nbf_log::error($sformatf("table_stream_2600: table has %0d words", f.tables[0].word_count()));
    env.mem.latency = 64;
    env.model.exact_flags = 16'(1 << FlagAborted);
    setup(f, first_trigger(f.tables[0]) + nlines * period + Lag + 1500);
    env.stim.fill_noise(rng, 6000);

    // The early trigger restarts the period
    w0 = first_trigger(f.tables[0]);
    for (int k = 0; k < nlines; k++) begin
      void'(env.plan_trigger(w0, k[0]));
      w0 += k == hit - 1 ? early : period;
    end
    env.lines[hit].table_not_ready = 1'b1;
    env.evaluate();
    foreach (env.lines[k]) begin
      bit [15:0] expected = k == hit - 1 ? 16'(1 << FlagAborted) :
          k == hit ? 16'(1 << FlagNotReady) : 16'd0;
      if (env.lines[k].exp_flags != expected)
        nbf_log::error($sformatf(
                       "table_stream_2600: line %0d planned flags 0x%04h", k, env.lines[k].exp_flags
                       ));
    end
    env.run(1'b0);
    for (int k = hit + 1; k < nlines; k++) begin
      longint cycles = env.mem.fetch_cycles(env.lines[k].table_addr, 4866);
      nbf_log::info($sformatf(
                    "table_stream_2600: line %0d table fetched in %0d sample periods", k, cycles / 2
                    ));
    end
    env.finish();
  endtask

  // Misalignment in the middle of a line flags every line whose window holds it and
  // excludes the channel from the line that swaps next
  task midline_misaligned();
    int len = 300;
    int w0[5];
    nbf_frame f;
    int misaligned_at;
    int missing_at;
    if (!require(16, 2)) return;
    f = new_frame(1, 1'b0, 0, 16, len);
    for (int k = 0; k < 5; k++) f.tables.push_back(random_table(f, 12));
    w0[0] = 60;
    w0[1] = w0[0] + 320;
    w0[2] = w0[1] + 320;
    w0[3] = w0[2] + 900;
    w0[4] = w0[3] + 900;
    setup(f, w0[4] + len + Lag + 1200);
    env.stim.fill_noise(rng, 6000);

    // Channel 5 off phase at w0 + 200 of line 1, while line 0 computes
    misaligned_at = w0[1] + 200;
    env.stim.set_valid(5, misaligned_at, misaligned_at + 2, ValidOffPhase);

    // Channel 9 drops a valid while line 2 computes
    missing_at = w0[2] + Lag + 150;
    env.stim.set_valid(9, missing_at, missing_at, ValidMissing);

    foreach (w0[k]) void'(env.plan_trigger(w0[k], k[0]));
    env.evaluate();
    begin
      bit [15:0] fault = 16'(1 << FlagChannelFault);
      bit [15:0] flags[5] = '{fault, fault, fault, 16'd0, 16'd0};
      bit [63:0] excluded[5] = '{64'd0, 64'd1 << 5, 64'd0, 64'd1 << 9, 64'd0};
      foreach (flags[k]) begin
        if (env.lines[k].exp_flags != flags[k] || env.lines[k].excluded != excluded[k])
          nbf_log::error($sformatf(
                         "midline_misaligned: line %0d planned flags 0x%04h exclusion 0x%016h",
                         k,
                         env.lines[k].exp_flags,
                         env.lines[k].excluded
                         ));
      end
    end
    env.run();
  endtask

  // A 150-sample clip at full scale or over range with the stuck run at 100 is no stuck
  // channel, and a real stuck channel is excluded with gain correction on the lines after it
  task skin_clip();
    int len = 400;
    int spacing = 1000;
    int w0[7];
    int clip = 150;
    nbf_frame f;
    if (!require(16, 2)) return;
    f = new_frame(1, 1'b0, 0, 16, len);
    for (int k = 0; k < 7; k++) f.tables.push_back(random_table(f, 12));
    env.stuck_run = 100;
    env.model.exact_flags = 16'(1 << FlagChannelSat);
    foreach (w0[k]) w0[k] = 40 + k * spacing;
    setup(f, w0[6] + len + Lag + 1200);
    env.stim.fill_noise(rng, 6000);

    // Clips in line 0
    env.stim.set_stuck(3, w0[0] + 100, w0[0] + 100 + clip - 1, 8191);
    env.stim.set_stuck(6, w0[0] + 300, w0[0] + 300 + clip - 1, -8192);
    env.stim.set_stuck(8, w0[0] + 500, w0[0] + 500 + clip - 1, 3000);
    env.stim.set_overrange(8, w0[0] + 500, w0[0] + 500 + clip - 1);

    // Stuck in line 1's window only, then across lines 3 and 4
    env.stim.set_stuck(11, w0[1] + 600, w0[1] + 950, 1234);
    env.stim.set_stuck(13, w0[3] + 600, w0[4] + 950, -777);

    foreach (w0[k]) void'(env.plan_trigger(w0[k], k[0]));
    env.evaluate();
    begin
      bit [15:0] fault = 16'(1 << FlagChannelFault);
      bit [15:0] flags[7] = '{16'(1 << FlagChannelSat), fault, 16'd0, fault, fault, 16'd0, 16'd0};
      bit [63:0] excluded[7] = '{64'd0, 64'd0, 64'd1 << 11, 64'd0, 64'd1 << 13, 64'd1 << 13, 64'd0};
      foreach (flags[k]) begin
        if (env.lines[k].exp_flags != flags[k] || env.lines[k].excluded != excluded[k])
          nbf_log::error($sformatf(
                         "skin_clip: line %0d planned flags 0x%04h exclusion 0x%016h",
                         k,
                         env.lines[k].exp_flags,
                         env.lines[k].excluded
                         ));
      end
    end
    env.run();
  endtask

  // The stream stalls for 48,000 sample periods while 24 lines of 2,000 samples end
  task long_stall_48k();
    int len = 2000;
    int spacing = len + Gap + 4;
    int stalled = 24;
    int queue_depth = 8;
    int stall = 48_000;
    int w0 = 40;
    bit [15:0] merged = '0;
    nbf_frame f;
    if (!require(16, 2)) return;
    f = new_frame(1, 1'b0, 0, NCH, len);
    for (int k = 0; k < 3; k++) f.tables.push_back(random_table(f, 8));
    env.mem.latency = 16;
    env.model.exact_flags = 16'(1 << FlagTruncated);
    setup(f, w0 + stalled * spacing + stall / 10 + 6000);
    env.stim.fill_noise(rng, 6000);
    for (int k = 0; k < stalled; k++) begin
      void'(env.plan_trigger(w0, k[0]));
      w0 += spacing;
    end

    // The stall starts in the middle of line 0 and ends after line 23's last output
    env.sink.stall_first = env.lines[0].w0 + Lag + 500;
    env.sink.stall_last  = env.sink.stall_first + stall - 1;
    if (env.lines[stalled-1].w0 + len - 1 + Lag >= env.sink.stall_last)
      nbf_log::error("long_stall_48k: line 23 ends after the stall");
    for (int k = 0; k < 2; k++)
      void'(env.plan_trigger(env.sink.stall_last + 200 - Lag + k * spacing, k[0]));

    // Saturation in the windows of lines 2 and 3, and of lines 14 and 15
    env.stim.set_saturating(7, env.lines[3].w0 + 100, env.lines[3].w0 + 119);
    env.stim.set_saturating(7, env.lines[15].w0 + 100, env.lines[15].w0 + 119);
    env.evaluate();

    // Lines 0 to 7 wait in the queue, and 8 to 23 are merged with the OR of their flags
    for (int k = 0; k < stalled; k++) env.lines[k].exp_flags[FlagTruncated] = 1'b1;
    for (int k = queue_depth; k < stalled; k++) merged |= env.lines[k].exp_flags;
    for (int k = queue_depth; k < stalled; k++) env.lines[k].exp_flags = merged;
    begin
      bit [15:0] truncated = 16'(1 << FlagTruncated);
      bit [15:0] sat = 16'(1 << FlagChannelSat);
      if (env.lines[0].exp_flags != truncated || env.lines[1].exp_flags != truncated
          || env.lines[2].exp_flags != (truncated | sat) || env.lines[3].exp_flags != (truncated | sat)
          || env.lines[4].exp_flags != truncated || merged != (truncated | sat)
          || env.lines[stalled].exp_flags != 0 || env.lines[stalled+1].exp_flags != 0)
        nbf_log::error("long_stall_48k: planned flags");
    end
    env.run(1'b0);
    if (!env.model_only) begin
      int first_beats = env.lines[0].beats_seen;
      if (first_beats < 500 || first_beats > 500 + 40)
        nbf_log::error(
            $sformatf(
            "long_stall_48k: line 0 delivered %0d beats, expected 500 and the FIFO", first_beats));
      for (int k = 1; k < stalled; k++)
      if (env.lines[k].beats_seen != 0)
        nbf_log::error($sformatf(
                       "long_stall_48k: line %0d delivered %0d beats during the stall",
                       k,
                       env.lines[k].beats_seen
                       ));
      if (env.sb.eol_beats != stalled + 2)
        nbf_log::error(
            $sformatf(
            "long_stall_48k: %0d end-of-line beats for %0d triggers", env.sb.eol_beats, stalled + 2
            ));
    end
    env.finish();
  endtask

  // Saturating bursts on 8 channels, half of them outside the aperture
  task sat_bursts();
    int len = 500;
    int spacing = 1100;
    int w0[6];
    int in_aperture[4] = '{18, 25, 33, 47};
    int outside[4] = '{2, 9, 50, 60};
    nbf_frame f;
    if (!require(64, 4)) return;
    f = new_frame(2, 1'b0, 16, 32, len);
    for (int k = 0; k < 6; k++) f.tables.push_back(random_table(f, 16));
    env.stuck_run = 64;
    env.model.exact_flags = 16'(1 << FlagChannelSat);
    foreach (w0[k]) w0[k] = 40 + k * spacing;
    setup(f, w0[5] + len + Lag + 1200);
    env.stim.fill_noise(rng, 6000);

    // Line 0: long constant clips inside, longer than the stuck run
    saturating_burst(in_aperture[0], w0[0] + 200, w0[0] + 499, 0);
    saturating_burst(in_aperture[1], w0[0] + 520, w0[0] + 819, 1);

    // Line 1: alternating full scale and over range inside, clips outside
    saturating_burst(in_aperture[2], w0[1] + 550, w0[1] + 589, 2);
    saturating_burst(in_aperture[3], w0[1] + 700, w0[1] + 719, 3);
    saturating_burst(outside[0], w0[1] + 100, w0[1] + 399, 0);

    // Line 2: bursts outside the aperture only
    foreach (outside[i]) saturating_burst(outside[i], w0[2] + 100 * i, w0[2] + 100 * i + 150, i);

    // Line 3: one full-scale sample on each of the four channels inside
    foreach (in_aperture[i])
      env.stim.set_sample(w0[3] + 600 + 7 * i, in_aperture[i], i[0] ? -8192 : 8191);

    // Line 4: every channel at once, inside and out
    foreach (in_aperture[i]) saturating_burst(in_aperture[i], w0[4] + 300, w0[4] + 400, i);
    foreach (outside[i]) saturating_burst(outside[i], w0[4] + 300, w0[4] + 400, i);

    foreach (w0[k]) void'(env.plan_trigger(w0[k], k[0]));
    env.evaluate();
    foreach (w0[k]) begin
      bit [15:0] expected = k == 2 || k == 5 ? 16'd0 : 16'(1 << FlagChannelSat);
      if (env.lines[k].exp_flags != expected || env.lines[k].excluded != 0 || !env.lines[k].check_data)
        nbf_log::error($sformatf(
                       "sat_bursts: line %0d planned flags 0x%04h exclusion 0x%016h",
                       k,
                       env.lines[k].exp_flags,
                       env.lines[k].excluded
                       ));
    end
    env.run();
  endtask

  // Channel events on the first and last index of a line's window and just outside it, and
  // on either side of a swap, one case per line
  task window_edges();
    int len = 200;
    int spacing = 1000;
    int nlines = 14;
    int w0[14];
    int swap[14];
    int window_end[14];
    nbf_frame f;
    if (!require(16, 1)) return;
    f = new_frame(0, 1'b0, 0, 16, len);
    for (int k = 0; k < nlines; k++) f.tables.push_back(random_table(f, 8));
    env.model.exact_flags = 16'(1 << FlagChannelSat);
    foreach (w0[k]) begin
      w0[k] = 100 + k * spacing;
      swap[k] = w0[k] + Lag - Gap;
      window_end[k] = w0[k] + len - 1 + Lag;
    end
    setup(f, w0[nlines-1] + len + Lag + 1200);
    env.stim.fill_noise(rng, 6000);

    // Tables 11 and 12 fail their CRC, so their windows end at the swap
    for (int k = 11; k <= 12; k++) begin
      bit [31:0] last = f.base + f.stride * 32'(k) + 32'(8 * (f.tables[k].word_count() - 1));
      env.mem.mem[last>>3] ^= 64'h1;
    end

    env.stim.set_stuck(1, w0[0] - 1, w0[0] - 1, 8191);
    env.stim.set_stuck(2, w0[1], w0[1], -8192);
    env.stim.set_overrange(3, window_end[2], window_end[2]);
    env.stim.set_stuck(4, window_end[3] + 1, window_end[3] + 1, 8191);
    env.stim.set_valid(5, window_end[4], window_end[4], ValidMissing);
    env.stim.set_valid(6, w0[6] - 1, w0[6] - 1, ValidOffPhase);
    env.stim.set_valid(7, swap[7] - 1, swap[7] - 1, ValidMissing);
    env.stim.set_valid(8, swap[9], swap[9], ValidBoth);
    env.stim.set_stuck(9, swap[11], swap[11], 8191);
    env.stim.set_stuck(10, swap[12] + 1, swap[12] + 1, -8192);

    foreach (w0[k]) void'(env.plan_trigger(w0[k], k[0]));
    env.evaluate();
    begin
      bit [15:0] sat = 16'(1 << FlagChannelSat);
      bit [15:0] fault = 16'(1 << FlagChannelFault);
      bit [15:0] crc = 16'(1 << FlagTableCrc);
      bit [15:0] flags[14] = '{
          16'd0,
          sat,
          sat,
          16'd0,
          fault,
          16'd0,
          16'd0,
          fault,
          16'd0,
          fault,
          16'd0,
          crc | sat,
          crc,
          16'd0
      };
      bit [15:0] excluded[14] = '{0, 0, 0, 0, 0, 1 << 5, 1 << 6, 1 << 7, 0, 0, 1 << 8, 0, 0, 0};
      foreach (flags[k]) begin
        if (env.lines[k].exp_flags != flags[k] || env.lines[k].excluded != 64'(excluded[k]))
          nbf_log::error($sformatf(
                         "window_edges: line %0d planned flags 0x%04h exclusion 0x%016h",
                         k,
                         env.lines[k].exp_flags,
                         env.lines[k].excluded
                         ));
      end
    end
    env.run();
  endtask

  // A stall across 15 line ends whose merged records mix a truncated line, a table that fails
  // its CRC and an empty line, so every merged end of line carries the OR of all three
  task stall_merge_mix();
    int len = 20;
    int spacing = 160;
    int stalled = 15;
    int first_merged = 9;
    int bad_line = 10;
    int empty_line = 12;
    int w0 = 40;
    bit [15:0] merged = '0;
    nbf_frame f;
    if (!require(16, 2)) return;
    f = new_frame(1, 1'b0, 0, NCH, len);
    for (int k = 0; k < stalled + 1; k++) f.tables.push_back(random_table(f, 2));
    env.mem.latency = 16;
    env.model.exact_flags = 16'(1 << FlagTruncated);
    setup(f, stalled * spacing + 2400);
    env.stim.fill_noise(rng, 6000);
    begin
      bit [31:0] last = f.base + f.stride * 32'(bad_line)
          + 32'(8 * (f.tables[bad_line].word_count() - 1));
      env.mem.mem[last>>3] ^= 64'h8000_0000;
    end

    for (int k = 0; k < stalled; k++) begin
      void'(env.plan_trigger(w0, k == empty_line + 1 ? 1'b1 : 1'b0));
      w0 += k == empty_line ? 1 : spacing;
    end
    env.sink.stall_first = env.lines[0].w0 + Lag - 20;
    env.sink.stall_last  = env.lines[stalled-1].w0 + Lag + len + 200;
    void'(env.plan_trigger(env.sink.stall_last + 300 - Lag));
    env.evaluate();

    // Line 0 fits in the output FIFO, lines 1 to 8 wait in the queue and the rest are merged
    for (int k = 1; k < stalled; k++)
      if (env.lines[k].valid) env.lines[k].exp_flags[FlagTruncated] = 1'b1;
    for (int k = first_merged; k < stalled; k++) merged |= env.lines[k].exp_flags;
    for (int k = first_merged; k < stalled; k++) env.lines[k].exp_flags = merged;
    for (int k = first_merged; k < stalled; k++) env.lines[k].dont_care = '0;
    if (merged != 16'((1 << FlagTruncated) | (1 << FlagTableCrc) | (1 << FlagAborted) | (1 << FlagEmpty))
        || env.lines[0].exp_flags != 0 || env.lines[stalled].exp_flags != 0
        || env.lines[1].exp_flags != 16'(1 << FlagTruncated))
      nbf_log::error($sformatf("stall_merge_mix: planned flags, merged 0x%04h", merged));
    env.run(1'b0);
    if (!env.model_only && env.sb.eol_beats != stalled + 1)
      nbf_log::error(
          $sformatf(
          "stall_merge_mix: %0d end-of-line beats for %0d triggers", env.sb.eol_beats, stalled + 1
          ));
    env.finish();
  endtask

endclass
