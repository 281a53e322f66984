// Top-level tests, selected by +TEST
typedef class nbf_tests_table_time;
typedef class nbf_tests_control;

class nbf_tests;
  nbf_env env;
  nbf_rng rng;
  int region;

  function new(nbf_env env);
    this.env = env;
    rng = env.rng;
  endfunction

  // Tests that only exercise the model finish at time 0, before the block leaves reset
  task run(string name);
    // The lock test needs the ADC valids low from reset
    if (name == "lock_needs_enable") env.adc.quiet = 1'b1;
    if (!env.model_only && name != "table_parser") env.start();
    case (name)
      "clean_b1": clean(0);
      "clean_b2": clean(1);
      "clean_b4": clean(2);
      "aperture": aperture();
      "half_full": half_full();
      "steered": steered();
      "length_extremes": length_extremes();
      "segments_512": segments_512();
      "boundary_runs": boundary_runs();
      "coarse_wrap": coarse_wrap();
      "back_to_back": back_to_back();
      "late_trigger": late_trigger();
      "crc_timing": crc_timing();
      "crc_pair_7", "crc_pair_6", "crc_pair_5", "crc_pair_4", "crc_alone_6": run_table_time(name);
      "fetch_under_triggers", "fetch_under_triggers_2", "fetch_under_retirements":
      run_table_time(name);
      "dynamic_aperture": dynamic_aperture();
      "coherent_sat": coherent_sat();
      "random_mix": random_mix();
      "case": file_case();
      "table_parser": table_parser();
      "table_errors": table_errors();
      "abort_empty": abort_empty();
      "adc_faults": adc_faults();
      "truncation": truncation();
      "watchdog": watchdog();
      "registers": registers();
      "trigger_phase": trigger_phase();
      "commit_between_lines": commit_between_lines();
      "trigger_during_crc": trigger_during_crc();
      "cancel_at_trigger": cancel_at_trigger();
      "long_stall": long_stall();
      "stall_release": stall_release();
      "sw_disable_gain": sw_disable_gain();
      "lock_majority": lock_majority();
      "fetch_time": fetch_time();
      "negative_full_scale": negative_full_scale();
      "commit_at_fetch_start": commit_at_fetch_start();
      "lock_needs_enable", "current_after_stop", "current_after_empty", "current_after_retire",
      "swaps_far_apart", "swaps_after_retirements": begin
        nbf_tests_control control = new(env);
        control.run_control(name);
      end
      default: begin
        bit found;
        run_extra(name, found);
        if (!found) nbf_log::error($sformatf("unknown test %s", name));
      end
    endcase
    env.finish();
  endtask

  // Table deadline and fetch start tests
  task run_table_time(string name);
    nbf_tests_table_time tests = new(env);
    tests.run_topic(name);
  endtask

  // Tests kept in the derived classes of their own files
  virtual task run_extra(string name, output bit found);
    found = 1'b0;
  endtask

  // Sizes a test needs from the build
  function bit require(int nch, int nbeam);
    if (NCH >= nch && NBEAM >= nbeam) return 1'b1;
    nbf_log::error(
        $sformatf(
        "test needs %0d channels and %0d beams, the build has %0d and %0d", nch, nbeam, NCH, NBEAM
        ));
    return 1'b0;
  endfunction

  // Frames and tables
  function nbf_frame new_frame(int beams_log2, bit half, int first, int width, int length);
    nbf_frame f = new();
    region++;
    f.base = 32'h0010_0000 * 32'(region) + 32'(8 * rng.range(0, 255));
    f.beams_log2 = beams_log2;
    f.half = half;
    f.first = first;
    f.width = width;
    f.length = length;
    return f;
  endfunction

  function void pick_boundaries(nbf_table_spec t, int sb, int span);
    int need = t.segs;
    int left = span;
    int s = 0;
    for (int v = 1; v <= span && need > 0; v++) begin
      if (rng.range(1, left) <= need) begin
        t.bnd[sb][s] = v;
        s++;
        need--;
      end
      left--;
    end
  endfunction

  // Codes that keep one stored lane inside 0 .. TauMax
  function void walk(nbf_table_spec t, int sb, int i, int step_percent);
    int tau = t.tau0[sb][i];
    for (int s = 0; s < t.segs; s++) begin
      int code = rng.chance(step_percent) ? rng.range(1, 2) : 0;
      int next = t.dir[sb][i] ? tau - code * t.unit[sb][i] : tau + code * t.unit[sb][i];
      if (next < 0 || next > TauMax) begin
        code = 0;
        next = tau;
      end
      t.code[sb][s][i] = 2'(code);
      tau = next;
    end
  endfunction

  function nbf_table_spec random_table(nbf_frame f, int segs, int tau_lo = 200, int tau_hi = 7400,
                                       int step_percent = 50, int start_max = 0);
    nbf_table_spec t = new(f.beams_log2, f.half, f.first, f.width, segs);
    int span = f.length - 1;
    if (span < segs) span = segs;
    if (span > 16383) span = 16383;
    for (int sb = 0; sb < t.stored_beams(); sb++) begin
      pick_boundaries(t, sb, span);
      for (int i = t.first_stored(); i < f.width; i++) begin
        t.tau0[sb][i] = rng.range(tau_lo, tau_hi);
        t.unit[sb][i] = rng.range(1, 4);
        t.dir[sb][i] = rng.range(0, 1) == 1;
        t.weight[sb][i] = rng.range(1, 4095);
        t.start[sb][i] = start_max > 0 ? rng.range(0, start_max) : 0;
        walk(t, sb, i, step_percent);
      end
      // Codes of channels a half table does not store are ignored, so fill them with noise
      for (int i = 0; i < t.first_stored(); i++) begin
        for (int s = 0; s < segs; s++) t.code[sb][s][i] = 2'(rng.range(0, 3));
      end
    end
    return t;
  endfunction

  // Cubic Lagrange interpolator, optionally detuned
  function void lagrange_bank(int jitter);
    for (int p = 0; p < 16; p++) begin
      real x = real'(p) / 16.0;
      real w[4];
      w[0] = -x * (x - 1.0) * (x - 2.0) / 6.0;
      w[1] = (x + 1.0) * (x - 1.0) * (x - 2.0) / 2.0;
      w[2] = -(x + 1.0) * x * (x - 2.0) / 2.0;
      w[3] = (x + 1.0) * x * (x - 1.0) / 6.0;
      for (int t = 0; t < 4; t++)
      env.coef[4*p+t] = int'(4096.0 * w[t]) + rng.range(-jitter, jitter);
    end
  endfunction

  function bit identity_bank();
    for (int k = 0; k < 64; k++) if (env.coef[k] != ((k % 4 == 1) ? 4096 : 0)) return 1'b0;
    return 1'b1;
  endfunction

  function int fetch_periods(nbf_table_spec t);
    return (t.word_count() + 2 * env.mem.latency) / 2 + 60;
  endfunction

  // Earliest trigger whose table, fetched from the start of the plan, is ready at its swap
  function int first_trigger(nbf_table_spec t);
    int at = fetch_periods(t) - (Lag - Gap) + 40;
    return at > 40 ? at : 40;
  endfunction

  // Registers, first frame, lock
  task setup(nbf_frame f, int nper, bit commit = 1'b1);
    env.stim = new(nper);
    env.place_frame(f);
    env.write_common();
    if (!identity_bank()) begin
      env.write_coefs(env.coef);
      env.write_ctrl(0, 0, 1);
    end
    if (commit) begin
      env.write_frame(f);
      env.write_ctrl(1);
      env.plan_commit(f);
    end
    env.enable_and_lock();
  endtask

  task go(bit clean = 1'b1);
    env.evaluate();
    if (clean) env.expect_clean();
    env.run();
    env.finish();
  endtask

  // One frame of full tables, two lines
  task clean(int beams_log2);
    int len = 384;
    nbf_frame f;
    if (!require(16, 1 << beams_log2)) return;
    f = new_frame(beams_log2, 1'b0, 0, NCH, len);
    f.tables.push_back(random_table(f, 24));
    f.tables.push_back(random_table(f, 24));
    if (beams_log2 == 1) env.sink.mode = ReadyRandom;
    setup(f, 3000);
    env.stim.fill_noise(rng, 6000);
    void'(env.plan_trigger(40, 1'b0));
    void'(env.plan_trigger(40 + len + Gap + 700, 1'b1));
    go();
  endtask

  // Widths 16 to 64 at several first channels, one frame each
  task aperture();
    int first[8] = '{0, 48, 37, 0, 20, 1, 15, 31};
    int width[8] = '{16, 16, 16, 64, 32, 16, 16, 16};
    int len = 256;
    int w0 = 40;
    nbf_frame f[8];
    if (!require(64, 4)) return;
    for (int k = 0; k < 8; k++) begin
      f[k] = new_frame(2, 1'b0, first[k], width[k], len);
      f[k].tables.push_back(random_table(f[k], 16));
    end
    env.sink.mode = ReadyStalls;
    setup(f[0], 8 * 900 + 1200);
    for (int k = 1; k < 8; k++) env.place_frame(f[k]);
    env.stim.fill_noise(rng, 6000);
    void'(env.plan_trigger(w0));
    for (int k = 1; k < 8; k++) begin
      int commit_at = w0 + Lag - Gap + 10;
      env.plan_frame_commit(commit_at, f[k]);
      w0 = commit_at + 60;
      void'(env.plan_trigger(w0, k % 2 == 1));
    end
    go();
  endtask

  // Equivalent full table of a half table
  function nbf_table_spec unfold(nbf_table_spec h);
    int nbeam = h.num_beams();
    int a = h.width;
    nbf_table_spec t = new(h.beams_log2, 1'b0, h.first, h.width, h.segs);
    for (int b = 0; b < nbeam; b++) begin
      int sb = (nbeam >= 2 && b >= nbeam / 2) ? nbeam - 1 - b : b;
      for (int s = 0; s < h.segs; s++) t.bnd[b][s] = h.bnd[sb][s];
      for (int i = 0; i < a; i++) begin
        int si = (nbeam == 1 ? i < a / 2 : b >= nbeam / 2) ? a - 1 - i : i;
        t.tau0[b][i] = h.tau0[sb][si];
        t.unit[b][i] = h.unit[sb][si];
        t.dir[b][i] = h.dir[sb][si];
        t.weight[b][i] = h.weight[sb][si];
        t.start[b][i] = h.start[sb][si];
        for (int s = 0; s < h.segs; s++) t.code[b][s][i] = h.code[sb][s][si];
      end
    end
    return t;
  endfunction

  // Half tables in 1, 2 and 4 beam modes, and a four-beam half table against its full table
  task half_full();
    int len = 320;
    int period = 1024;
    nbf_frame f[5];
    int w0[5];
    if (!require(64, 4)) return;
    f[0] = new_frame(0, 1'b1, 0, 64, len);
    f[1] = new_frame(1, 1'b1, 8, 48, len);
    f[2] = new_frame(2, 1'b1, 16, 32, len);
    f[3] = new_frame(2, 1'b1, 0, 64, len);
    f[4] = new_frame(2, 1'b0, 0, 64, len);
    for (int k = 0; k < 4; k++) f[k].tables.push_back(random_table(f[k], 40));
    f[4].tables.push_back(unfold(f[3].tables[0]));

    setup(f[0], 7000);
    for (int k = 1; k < 5; k++) env.place_frame(f[k]);
    env.stim.fill_periodic(rng, 6000, period);

    // Lines on the same phase of the periodic samples see the same echoes
    w0[0] = 40;
    for (int k = 1; k < 5; k++) w0[k] = ((w0[k-1] + Lag + 120) / period + 1) * period + 40;
    void'(env.plan_trigger(w0[0]));
    for (int k = 1; k < 5; k++) begin
      env.plan_frame_commit(w0[k-1] + Lag - Gap + 10, f[k]);
      void'(env.plan_trigger(w0[k]));
    end
    env.evaluate();
    env.expect_clean();
    check_same_lanes(env.lines[3].table_seen, env.lines[4].table_seen);
    env.run(1'b0);
    if (!env.model_only) begin
      if (env.lines[3].seen_data.size() != len || env.lines[4].seen_data.size() != len)
        nbf_log::error("half_full: half or full line incomplete");
      else
        for (int n = 0; n < len; n++)
        if (env.lines[3].seen_data[n] != env.lines[4].seen_data[n]) begin
          nbf_log::error($sformatf(
                         "half_full: index %0d half 0x%016h full 0x%016h",
                         n,
                         env.lines[3].seen_data[n],
                         env.lines[4].seen_data[n]
                         ));
          break;
        end
    end
    env.finish();
  endtask

  function void check_same_lanes(nbf_decoded a, nbf_decoded b);
    for (int beam = 0; beam < 4; beam++) begin
      for (int c = 0; c < 64; c++) begin
        if (a.used[beam][c] != b.used[beam][c] || a.tau0[beam][c] != b.tau0[beam][c]
            || a.weight[beam][c] != b.weight[beam][c] || a.unit[beam][c] != b.unit[beam][c]
            || a.dir[beam][c] != b.dir[beam][c] || a.start[beam][c] != b.start[beam][c])
          nbf_log::error($sformatf("lane %0d/%0d differs between half and full decode", beam, c));
        for (int s = 0; s < a.segs; s++)
        if (a.used[beam][c] && a.code[beam][s][c] != b.code[beam][s][c])
          nbf_log::error($sformatf(
                         "code %0d of lane %0d/%0d differs between half and full decode", s, beam, c
                         ));
      end
    end
  endfunction

  // Linear steering, then a focus whose outer delays grow
  task steered();
    int len = 1024;
    nbf_frame f;
    nbf_table_spec linear;
    nbf_table_spec focus;
    if (!require(64, 4)) return;
    f = new_frame(2, 1'b0, 0, 64, len);
    linear = new(2, 1'b0, 0, 64, 128);
    focus = new(2, 1'b0, 0, 64, 200);
    for (int b = 0; b < 4; b++) begin
      for (int s = 0; s < 128; s++) linear.bnd[b][s] = 8 * (s + 1);
      for (int s = 0; s < 200; s++) focus.bnd[b][s] = 5 * (s + 1);
      for (int i = 0; i < 64; i++) begin
        int slope = 12 * (2 * b - 3);
        int outer = i < 32 ? 31 - i : i - 32;
        linear.tau0[b][i] = 3800 + slope * (i - 32);
        linear.unit[b][i] = 1 + b;
        linear.dir[b][i] = i < 32;
        linear.weight[b][i] = 1024 + 40 * outer;
        for (int s = 0; s < 128; s++) linear.code[b][s][i] = 2'((s + i) % 3 == 0 ? 1 : 0);

        focus.tau0[b][i] = 1500 + outer * outer + 7 * b;
        focus.unit[b][i] = outer >= 24 ? 4 : outer >= 12 ? 2 : 1;
        focus.dir[b][i] = 1'b0;
        focus.weight[b][i] = 4095 - 60 * outer;
        for (int s = 0; s < 200; s++)
        focus.code[b][s][i] = 2'(outer >= 24 ? 2 : outer >= 12 ? 1 : (s % 4 == 0));
      end
    end
    f.tables.push_back(linear);
    f.tables.push_back(focus);
    env.sink.mode = ReadyRandom;
    env.sink.ready_percent = 85;
    setup(f, 4500);
    env.stim.fill_noise(rng, 6000);
    void'(env.plan_trigger(first_trigger(linear)));
    void'(env.plan_trigger(first_trigger(linear) + len + Gap + 300, 1'b1));
    go();
  endtask

  // Lines of one sample, then the longest line
  task length_extremes();
    int long_len = MaxLen;
    nbf_frame short_frame;
    nbf_frame long_frame;
    int w0 = 40;
    if (!require(16, 4)) return;
    short_frame = new_frame(2, 1'b0, 0, NCH, 1);
    short_frame.tables.push_back(random_table(short_frame, 4));
    short_frame.tables.push_back(random_table(short_frame, 0));
    long_frame = new_frame(2, 1'b1, 0, NCH, long_len);
    long_frame.tables.push_back(random_table(long_frame, 512, 2000, 5600, 30));
    setup(short_frame, 3 * 600 + 2500 + long_len + 1500);
    env.place_frame(long_frame);
    env.stim.fill_noise(rng, 6000);
    for (int k = 0; k < 3; k++) begin
      void'(env.plan_trigger(w0, k[0]));
      w0 += 600;
    end
    env.plan_frame_commit(w0 - 600 + Lag, long_frame);
    w0 = w0 - 600 + Lag + fetch_periods(long_frame.tables[0]) - (Lag - Gap) + 40;
    void'(env.plan_trigger(w0));
    go();
  endtask

  // 512 boundaries on every beam of the largest table
  task segments_512();
    int len = 2048;
    nbf_frame f;
    nbf_table_spec t;
    if (!require(64, 4)) return;
    f = new_frame(2, 1'b0, 0, 64, len);
    t = random_table(f, 512, 1500, 6000, 60);
    f.tables.push_back(t);
    if (t.word_count() != 4866)
      nbf_log::error($sformatf("segments_512: table has %0d words", t.word_count()));
    setup(f, 200 + fetch_periods(t) + len + 1200);
    env.stim.fill_noise(rng, 6000);
    void'(env.plan_trigger(fetch_periods(t) + 100));
    go();
  endtask

  // Boundaries on consecutive samples, alone and in runs, on all beams
  task boundary_runs();
    int len = 512;
    nbf_frame f;
    nbf_table_spec t;
    if (!require(64, 4)) return;
    f = new_frame(2, 1'b0, 0, 64, len);
    t = new(2, 1'b0, 0, 64, 96);
    for (int b = 0; b < 4; b++) begin
      int n = 3 + b;
      int s = 0;
      while (s < 96) begin
        int run = (s / 8) % 2 == 0 ? 2 : 1 + (s % 7);
        for (int r = 0; r < run && s < 96; r++) begin
          t.bnd[b][s] = n;
          n++;
          s++;
        end
        n += 1 + rng.range(0, 9);
      end
      for (int i = 0; i < 64; i++) begin
        t.tau0[b][i] = rng.range(1500, 6000);
        t.unit[b][i] = rng.range(1, 4);
        t.dir[b][i] = rng.range(0, 1) == 1;
        t.weight[b][i] = rng.range(512, 4095);
        walk(t, b, i, 80);
      end
    end
    f.tables.push_back(t);
    env.sink.mode = ReadyStalls;
    setup(f, 2600);
    env.stim.fill_noise(rng, 6000);
    void'(env.plan_trigger(first_trigger(t)));
    go();
  endtask

  // Coarse steps that land on the same sample as a phase wrap, up and down
  task coarse_wrap();
    int len = 256;
    nbf_frame f;
    nbf_table_spec t;
    if (!require(64, 4)) return;
    f = new_frame(2, 1'b0, 0, 64, len);
    t = new(2, 1'b0, 0, 64, 40);
    lagrange_bank(0);
    for (int b = 0; b < 4; b++) begin
      for (int s = 0; s < 40; s++) t.bnd[b][s] = 5 * s + 3 + (s % 3 == 0 ? 1 : 0) + b;
      for (int i = 0; i < 64; i++) begin
        int u = 1 + (i % 4);
        bit down = (i / 4) % 2 == 1;
        t.unit[b][i] = u;
        t.dir[b][i] = down;
        t.weight[b][i] = 2048 + 16 * i;
        // Start one step from a multiple of 16 so that every step wraps the phase
        t.tau0[b][i] = down ? 16 * (100 + 3 * i + b) + u - 1 : 16 * (100 + 3 * i + b) + 16 - u;
        for (int s = 0; s < 40; s++) t.code[b][s][i] = 2'(1 + (s % 2) * ((i / 8) % 2));
      end
    end
    f.tables.push_back(t);
    setup(f, 1500);
    env.stim.fill_noise(rng, 6000);
    void'(env.plan_trigger(40, 1'b1));
    go();
  endtask

  // Lines exactly the length plus GAP apart, then one a sample sooner
  task back_to_back();
    int len = 128;
    int w0 = 60;
    nbf_frame f;
    if (!require(16, 2)) return;
    f = new_frame(1, 1'b0, 0, 16, len);
    for (int k = 0; k < 3; k++) f.tables.push_back(random_table(f, 6));
    env.sink.mode = ReadyRandom;
    env.sink.ready_percent = 80;
    setup(f, 8 * (len + Gap) + 1200);
    env.stim.fill_noise(rng, 6000);
    for (int k = 0; k < 6; k++) begin
      void'(env.plan_trigger(w0, k[0]));
      w0 += len + Gap;
    end
    w0 -= 1;
    void'(env.plan_trigger(w0));
    void'(env.plan_trigger(w0 + len + Gap));
    env.evaluate();
    foreach (env.lines[j]) begin
      bit [15:0] expected = j == 5 ? 16'(1 << FlagAborted) : 16'd0;
      if (env.lines[j].exp_flags != expected || !env.lines[j].valid)
        nbf_log::error($sformatf(
                       "back_to_back: line %0d planned flags 0x%04h", j, env.lines[j].exp_flags));
    end
    if (env.lines[5].len_eff != len - 1) nbf_log::error("back_to_back: aborted line length");
    env.run();
    env.finish();
  endtask

  // A frame whose first trigger comes long after the commit
  task late_trigger();
    int len = 512;
    int delay = 6000;
    nbf_frame f;
    if (!require(16, 4)) return;
    f = new_frame(2, 1'b0, 0, NCH, len);
    f.tables.push_back(random_table(f, 32));
    setup(f, delay + 2 * len + 2500);
    env.stim.fill_noise(rng, 6000);
    void'(env.plan_trigger(delay));
    void'(env.plan_trigger(delay + len + Gap + 900));
    go();
  endtask

  // The CRC word arrives three periods before the swap, then one period after it
  task crc_timing();
    int len = 128;
    int w0[3] = '{100, 300, 1100};
    int lead;
    nbf_frame f;
    nbf_table_spec t[3];
    if (!require(16, 4)) return;
    f = new_frame(2, 1'b0, 0, NCH, len);
    for (int k = 0; k < 3; k++) begin
      t[k] = random_table(f, 8);
      f.tables.push_back(t[k]);
    end
    setup(f, 2500);
    env.stim.fill_noise(rng, 6000);
    for (int k = 0; k < 3; k++) void'(env.plan_trigger(w0[k]));
    if (!$value$plusargs("CRC_LEAD=%d", lead)) lead = 3;
    env.mem.hold_index[f.base+32'(8*(t[0].word_count()-1))] = w0[0] + Lag - Gap - lead;
    env.mem.hold_index[f.base+f.stride+32'(8*(t[1].word_count()-1))] = w0[1] + Lag - Gap + 1;
    env.lines[1].table_not_ready = 1'b1;
    env.evaluate();
    if (env.lines[0].exp_flags != 0 || env.lines[2].exp_flags != 0
        || env.lines[1].exp_flags != 16'(1 << FlagNotReady))
      nbf_log::error("crc_timing: planned flags");
    env.run();
    env.finish();
  endtask

  // Dynamic-aperture start samples, lines stay clean
  task dynamic_aperture();
    int len = 400;
    nbf_frame f;
    nbf_frame g;
    nbf_table_spec t;
    if (!require(64, 4)) return;
    f = new_frame(2, 1'b0, 0, 64, len);
    t = random_table(f, 32);
    for (int b = 0; b < 4; b++) begin
      for (int i = 0; i < 64; i++) begin
        int outer = i < 32 ? 31 - i : i - 32;
        t.start[b][i] = 12 * outer + rng.range(0, 5) + (b == 3 && outer > 28 ? 500 : 0);
      end
    end
    f.tables.push_back(t);
    g = new_frame(1, 1'b1, 4, 56, len);
    g.tables.push_back(random_table(g, 32, 200, 7400, 50, 300));
    setup(f, 2600);
    env.place_frame(g);
    env.stim.fill_noise(rng, 6000);
    void'(env.plan_trigger(40));
    env.plan_frame_commit(40 + Lag, g);
    void'(env.plan_trigger(40 + Lag + 100));
    go();
  endtask

  // 64 coherent channels, largest weight and an interpolator gain near 3 at phase 8
  task coherent_sat();
    int len = 256;
    int w0 = 60;
    int peaks[4] = '{50, 80, 120, 200};
    nbf_frame f;
    nbf_table_spec t;
    if (!require(64, 4)) return;
    f = new_frame(2, 1'b0, 0, 64, len);
    t = new(2, 1'b0, 0, 64, 0);
    for (int b = 0; b < 4; b++) begin
      for (int i = 0; i < 64; i++) begin
        t.tau0[b][i]   = 16 * 8 + 8;
        t.weight[b][i] = 4095;
      end
    end
    f.tables.push_back(t);
    env.coef[4*8+0] = -2048;
    env.coef[4*8+1] = 8191;
    env.coef[4*8+2] = 8191;
    env.coef[4*8+3] = -2048;
    setup(f, 1500);
    for (int i = 0; i < env.stim.nper; i++) begin
      int v = rng.range(-100, 100);
      for (int c = 0; c < 64; c++) env.stim.set_sample(i, c, v);
    end
    foreach (peaks[k]) begin
      int at = w0 + peaks[k] + 8;
      int v = k % 2 == 0 ? 4000 : -4000;
      for (int c = 0; c < 64; c++) begin
        env.stim.set_sample(at - 1, c, 0);
        env.stim.set_sample(at, c, v);
        env.stim.set_sample(at + 1, c, v);
        env.stim.set_sample(at + 2, c, 0);
      end
    end
    void'(env.plan_trigger(w0));
    env.evaluate();
    if (env.lines[0].exp_flags != 16'(1 << FlagOutputSat))
      nbf_log::error($sformatf("coherent_sat: planned flags 0x%04h", env.lines[0].exp_flags));
    env.lines[0].check_data = 1'b1;
    env.run();
    env.finish();
  endtask

  // Random clean lines across modes, apertures, lengths and tables
  task random_mix();
    int nframes = rng.range(4, 6);
    nbf_frame f[$];
    int w0 = 0;
    int fetch_from = 0;
    int total_lines = 0;
    int max_beams_log2 = NBEAM >= 4 ? 2 : NBEAM >= 2 ? 1 : 0;
    env.out_shift = rng.range(3, 5);
    env.mem.latency = rng.range(8, 96);
    env.mem.arready_percent = rng.chance(50) ? 100 : 60;
    env.trig.width = rng.range(1, 3);
    lagrange_bank(rng.range(0, 40));
    env.sink.mode = nbf_ready_e'(rng.range(0, 2));
    for (int k = 0; k < nframes; k++) begin
      int width = 2 * rng.range(8, NCH / 2);
      int length = rng.chance(20) ? rng.range(1, 40) : rng.range(100, 1400);
      nbf_frame fr = new_frame(
          rng.range(0, max_beams_log2), rng.range(0, 1) == 1, 0, width, length
      );
      int ntables = rng.range(1, 3);
      fr.first = rng.range(0, NCH - width);
      for (int j = 0; j < ntables; j++)
      fr.tables.push_back(random_table(fr, rng.range(0, 48), 200, 7400, 50, rng.chance(30) ? 200 : 0
                          ));
      f.push_back(fr);
    end
    setup(f[0], 40000);
    for (int k = 1; k < nframes; k++) env.place_frame(f[k]);
    env.stim.fill_noise(rng, 5000);

    for (int k = 0; k < nframes; k++) begin
      int nlines = rng.range(1, 3);
      if (k > 0) begin
        int commit_at = w0 + Lag - Gap + 8;
        if (rng.chance(30)) begin
          bit [63:0] enable = '1;
          enable[rng.range(0, NCH-1)] = 1'b0;
          env.ch_enable = enable;
          env.plan_write(commit_at, RegChEnableLo, enable[31:0]);
          env.plan_write(commit_at, RegChEnableHi, enable[63:32]);
        end
        env.plan_frame_commit(commit_at, f[k]);
        fetch_from = commit_at;
      end
      for (int j = 0; j < nlines; j++) begin
        nbf_table_spec t = f[k].tables[j%f[k].tables.size()];
        int earliest = fetch_from + fetch_periods(t) - (Lag - Gap) + 20;
        int next = total_lines == 0 ? 40 : w0 + f[k-(j==0?1 : 0)].length + Gap + rng.range(0, 60);
        if (k > 0 && j == 0 && next < fetch_from + 20) next = fetch_from + 20;
        if (next < earliest) next = earliest;
        w0 = next;
        void'(env.plan_trigger(w0, rng.range(0, 1) == 1));
        fetch_from = w0 + Lag - Gap;
        total_lines++;
      end
    end
    if (w0 + 3000 > env.stim.nper)
      nbf_log::error($sformatf("random_mix: plan of %0d periods too short", env.stim.nper));
    go();
  endtask

  // Case directory shared with the Python companion
  function int open_any(string path);
    string prefix = "";
    for (int up = 0; up < 6; up++) begin
      int fd = $fopen({prefix, path}, "r");
      if (fd != 0) return fd;
      prefix = {prefix, "../"};
    end
    nbf_log::error($sformatf("case: cannot open %s", path));
    return 0;
  endfunction

  function void split(string text, string sep, ref string parts[$]);
    string item = "";
    parts.delete();
    for (int k = 0; k < text.len(); k++) begin
      if (text.substr(k, k) == sep) begin
        if (item != "") parts.push_back(item);
        item = "";
      end else if (text[k] != "\n" && text[k] != "\r" && text[k] != " " && text[k] != "\t") begin
        item = {item, text.substr(k, k)};
      end
    end
    if (item != "") parts.push_back(item);
  endfunction

  function void read_words(string path, ref bit [63:0] words[$]);
    int fd = open_any(path);
    string text;
    words.delete();
    if (fd == 0) return;
    while ($fgets(
        text, fd
    ) > 0) begin
      bit [63:0] w;
      if ($sscanf(text, "%h", w) == 1) words.push_back(w);
    end
    $fclose(fd);
  endfunction

  task file_case();
    string dir;
    string text;
    string key;
    string value;
    string parts[$];
    string tables[$];
    string coef_file;
    string adc_file;
    int trig[$];
    int fd;
    int nch = NCH;
    int nbeam = NBEAM;
    int stride = 0;
    bit [63:0] enable = '1;
    nbf_frame f;
    bit [63:0] words[$];
    int rows;
    int nper;
    int errors_before;

    errors_before = nbf_log::errors;
    if (!$value$plusargs("CASE=%s", dir)) begin
      nbf_log::error("case: +CASE=dir missing");
      env.finish();
    end
    f = new_frame(2, 1'b0, 0, NCH, 1024);
    f.base = 32'h0001_0000;
    fd = open_any({dir, "/case.txt"});
    if (fd == 0) env.finish();
    while ($fgets(
        text, fd
    ) > 0) begin
      int eq = -1;
      for (int k = 0; k < text.len(); k++) if (text[k] == "=" && eq < 0) eq = k;
      if (eq <= 0) continue;
      key   = text.substr(0, eq - 1);
      value = text.substr(eq + 1, text.len() - 1);
      split(value, ",", parts);
      case (key)
        "nch": nch = value.atoi();
        "nbeam": nbeam = value.atoi();
        "beams_log2": f.beams_log2 = value.atoi();
        "half": f.half = value.atoi() != 0;
        "first": f.first = value.atoi();
        "width": f.width = value.atoi();
        "length": f.length = value.atoi();
        "out_shift": env.out_shift = value.atoi();
        "ch_enable":
        if (parts.size() == 0 || $sscanf(parts[0], "%h", enable) != 1)
          nbf_log::error("case: ch_enable unreadable");
        "trig": foreach (parts[k]) trig.push_back(parts[k].atoi());
        "tables": tables = parts;
        "coef": coef_file = parts[0];
        "adc": adc_file = parts[0];
        "stride": stride = value.atoi();
        default: nbf_log::error($sformatf("case: unknown key %s", key));
      endcase
    end
    $fclose(fd);
    if (nch != NCH || nbeam != NBEAM)
      nbf_log::error($sformatf(
                     "case: written for %0d channels and %0d beams, the build has %0d and %0d",
                     nch,
                     nbeam,
                     NCH,
                     NBEAM
                     ));
    if (nbf_log::errors != errors_before) env.finish();
    env.ch_enable = enable;

    // Coefficients
    read_words({dir, "/", coef_file}, words);
    if (words.size() != 64) nbf_log::error($sformatf("case: %0d coefficients", words.size()));
    for (int k = 0; k < 64 && k < words.size(); k++)
      env.coef[k] = nbf_model::signed14(words[k][13:0]);

    // Tables at base + j * stride
    f.lines = tables.size();
    begin
      int largest = 0;
      foreach (tables[j]) begin
        read_words({dir, "/", tables[j]}, words);
        if (words.size() > largest) largest = words.size();
      end
      f.stride = 32'(stride != 0 ? stride : 8 * largest);
      foreach (tables[j]) begin
        read_words({dir, "/", tables[j]}, words);
        env.mem.load(f.base + f.stride * 32'(j), words);
      end
    end

    // Samples, extended with zeros past the last window
    fd = open_any({dir, "/", adc_file});
    if (fd == 0) env.finish();
    rows = 0;
    begin
      bit [15:0] sample_rows[$];
      while ($fgets(
          text, fd
      ) > 0) begin
        split(text, " ", parts);
        if (parts.size() == 0) continue;
        if (parts.size() != NCH)
          nbf_log::error($sformatf("case: adc row %0d has %0d words", rows, parts.size()));
        for (int c = 0; c < NCH; c++)
        sample_rows.push_back(c < parts.size() ? 16'(parts[c].atohex()) : 16'd0);
        rows++;
      end
      $fclose(fd);
      nper = rows;
      if (trig.size() > 0 && trig[$] + f.length + Lag + 600 > nper)
        nper = trig[$] + f.length + Lag + 600;
      env.stim = new(nper);
      for (int k = 0; k < sample_rows.size(); k++) env.stim.word[k] = sample_rows[k];
    end

    env.plan_commit(f);
    foreach (trig[k]) void'(env.plan_trigger(trig[k]));
    void'($value$plusargs("OUT=%s", env.out_file));

    if (!env.model_only) begin
      env.write_common();
      env.write_coefs(env.coef);
      env.write_ctrl(0, 0, 1);
      env.write_frame(f);
      env.write_ctrl(1);
      env.enable_and_lock();
    end
    env.evaluate();
    env.run();
    env.finish();
  endtask
  // Manifest of the shared table files
  typedef struct {
    string file;
    int beams_log2;
    bit half;
    int first;
    int width;
    int words;
    string expect_result;
    int word;
  } manifest_t;

  function void read_manifest(ref manifest_t entries[$]);
    int fd = open_any("dv/tests/cases/manifest.txt");
    string text;
    string parts[$];
    entries.delete();
    if (fd == 0) return;
    while ($fgets(
        text, fd
    ) > 0) begin
      manifest_t m;
      if (text.len() == 0 || text[0] == "#") continue;
      m.word = -1;
      split(text, " ", parts);
      foreach (parts[k]) begin
        int eq = -1;
        string key;
        string value;
        for (int p = 0; p < parts[k].len(); p++) if (parts[k][p] == "=" && eq < 0) eq = p;
        if (eq <= 0) continue;
        key   = parts[k].substr(0, eq - 1);
        value = parts[k].substr(eq + 1, parts[k].len() - 1);
        case (key)
          "file": m.file = value;
          "beams_log2": m.beams_log2 = value.atoi();
          "half": m.half = value.atoi() != 0;
          "first": m.first = value.atoi();
          "width": m.width = value.atoi();
          "words": m.words = value.atoi();
          "expect": m.expect_result = value;
          "word": m.word = value.atoi();
          default: ;
        endcase
      end
      if (m.file != "") entries.push_back(m);
    end
    $fclose(fd);
    if (entries.size() == 0) nbf_log::error("manifest: no tables listed");
  endfunction

  function nbf_line manifest_line(manifest_t m);
    nbf_line ln = new();
    ln.beams_log2 = m.beams_log2;
    ln.half = m.half;
    ln.first = m.first;
    ln.width = m.width;
    return ln;
  endfunction

  function nbf_decoded decode_file(manifest_t m);
    bit [63:0] words[$];
    bit [1:0] resp[$];
    nbf_decoded d = new();
    read_words({"dv/tests/cases/", m.file}, words);
    foreach (words[j]) resp.push_back(2'b00);
    env.model.decode(words, resp, manifest_line(m), d);
    return d;
  endfunction

  // The model's parser against the expectations of the shared table files
  task table_parser();
    manifest_t entries[$];
    int checked = 0;
    int pairs = 0;
    read_manifest(entries);
    foreach (entries[k]) begin
      bit [63:0] words[$];
      bit [1:0] resp[$];
      nbf_decoded d = new();
      nbf_line ln = manifest_line(entries[k]);
      string seen;
      read_words({"dv/tests/cases/", entries[k].file}, words);
      if (words.size() != entries[k].words)
        nbf_log::error(
            $sformatf(
            "%s: %0d words, manifest says %0d", entries[k].file, words.size(), entries[k].words));
      foreach (words[j]) resp.push_back(2'b00);
      env.model.decode(words, resp, ln, d);
      seen = d.flags == 0 ? "good" : d.flags == 16'(1 << FlagTableCrc) ? "TABLE_CRC"
           : d.flags == 16'(1 << FlagTableFormat) ? "TABLE_FORMAT" : $sformatf("0x%04h", d.flags);
      if (seen != entries[k].expect_result || (d.flags != 0 && d.fail_word != entries[k].word))
        nbf_log::error($sformatf(
                       "%s: parser gives %s at word %0d, expected %s at word %0d",
                       entries[k].file,
                       seen,
                       d.fail_word,
                       entries[k].expect_result,
                       entries[k].word
                       ));
      checked++;
    end

    // A half table decodes to the same lanes as the table it stands for
    foreach (entries[k]) begin
      string name = entries[k].file;
      string stem;
      nbf_decoded half_lanes;
      nbf_decoded full_lanes;
      int partner = -1;
      if (name.len() < 10 || name.substr(name.len() - 9, name.len() - 1) != "_half.hex") continue;
      stem = name.substr(0, name.len() - 10);
      foreach (entries[m]) if (entries[m].file == {stem, "_full.hex"}) partner = m;
      if (partner < 0) foreach (entries[m]) if (entries[m].file == {stem, ".hex"}) partner = m;
      if (partner < 0 || entries[k].expect_result != "good") continue;
      half_lanes = decode_file(entries[k]);
      full_lanes = decode_file(entries[partner]);
      check_same_lanes(half_lanes, full_lanes);
      pairs++;
    end
    if (pairs == 0) nbf_log::error("table_parser: no half table with its full table");
    nbf_log::info($sformatf("table_parser: %0d tables and %0d half tables checked", checked, pairs
                  ));
    if (checked == 0) nbf_log::error("table_parser: nothing checked");
    env.finish();
  endtask

  // Rejected tables and error responses give invalid lines without data
  task table_errors();
    manifest_t entries[$];
    manifest_t bad[$];
    nbf_frame f;
    bit [63:0] words[$];
    int w0 = 40;
    int len = 64;
    int spacing = 400;
    int good_index;
    if (!require(64, 2)) return;
    read_manifest(entries);
    foreach (entries[k])
      if (entries[k].expect_result != "good" && entries[k].beams_log2 == 1 && !entries[k].half
          && entries[k].first == 8 && entries[k].width == 32)
        bad.push_back(entries[k]);
    if (bad.size() == 0) begin
      nbf_log::error("table_errors: no rejected tables in the manifest");
      env.finish();
    end

    // Every other table is good, and two good tables get error responses
    f = new_frame(1, 1'b0, 8, 32, len);
    f.stride = 32'h1000;
    for (int k = 0; k < bad.size(); k++) begin
      f.tables.push_back(random_table(f, 8));
      f.tables.push_back(random_table(f, 8));
    end
    f.tables.push_back(random_table(f, 8));
    f.tables.push_back(random_table(f, 8));
    setup(f, 2 * (bad.size() + 2) * spacing + 1500);
    foreach (bad[k]) begin
      read_words({"dv/tests/cases/", bad[k].file}, words);
      env.mem.load(f.base + f.stride * 32'(2 * k), words);
    end
    good_index = 2 * bad.size();
    env.mem.resp_map[f.base+f.stride*32'(good_index)+32'(8*5)] = 2'b10;
    env.mem.resp_map[f.base+f.stride*32'(good_index+1)] = 2'b11;
    env.stim.fill_noise(rng, 6000);
    for (int k = 0; k < f.tables.size(); k++) begin
      void'(env.plan_trigger(w0));
      w0 += spacing;
    end
    void'(env.plan_trigger(w0));
    env.evaluate();
    foreach (env.lines[j]) begin
      bit [15:0] expected = '0;
      if (j < good_index && j % 2 == 0)
        expected = bad[j/2].expect_result == "TABLE_CRC" ? 16'(1 << FlagTableCrc) : 16'(1 << FlagTableFormat);
      if (j == good_index) expected = 16'(1 << FlagTableAxi);
      if (j == good_index + 1) expected = 16'(1 << FlagTableAxi);
      if (j == good_index + 2)
        expected = bad[0].expect_result == "TABLE_CRC" ? 16'(1 << FlagTableCrc) : 16'(1 << FlagTableFormat);
      if (env.lines[j].exp_flags != expected)
        nbf_log::error($sformatf(
                       "table_errors: line %0d planned flags 0x%04h, meant 0x%04h",
                       j,
                       env.lines[j].exp_flags,
                       expected
                       ));
    end
    env.run();
    env.finish();
  endtask

  // Triggers in consecutive periods give empty lines, a later one cuts a line short
  task abort_empty();
    int len = 400;
    int cut = 300;
    int w0 = 60;
    nbf_frame f;
    if (!require(16, 4)) return;
    f = new_frame(2, 1'b0, 0, NCH, len);
    for (int k = 0; k < 4; k++) f.tables.push_back(random_table(f, 10));
    setup(f, 3500);
    env.stim.fill_noise(rng, 6000);
    void'(env.plan_trigger(w0, 1'b0));
    void'(env.plan_trigger(w0 + 1, 1'b0));
    void'(env.plan_trigger(w0 + 2, 1'b1));
    void'(env.plan_trigger(w0 + 2 + Gap));
    void'(env.plan_trigger(w0 + 2 + Gap + cut + Gap));
    void'(env.plan_trigger(w0 + 2 + Gap + cut + Gap + len + Gap + 700));
    env.evaluate();
    begin
      bit [15:0] empty = 16'((1 << FlagAborted) | (1 << FlagEmpty));
      bit [15:0] expected[6] = '{empty, empty, empty, 16'(1 << FlagAborted), 16'd0, 16'd0};
      foreach (expected[j])
      if (env.lines[j].exp_flags != expected[j])
        nbf_log::error($sformatf(
                       "abort_empty: line %0d planned flags 0x%04h", j, env.lines[j].exp_flags));
      if (env.lines[3].len_eff != cut) nbf_log::error("abort_empty: cut line length");
    end
    env.run();
    env.finish();
  endtask

  // Channel faults flag the line whose window holds them and exclude the channels from the next one
  task adc_faults();
    int len = 200;
    int w0[3] = '{40, 800, 1700};
    int from = w0[0] + Lag - Gap + 40;
    nbf_frame f;
    if (!require(64, 2)) return;
    f = new_frame(1, 1'b0, 0, 32, len);
    for (int k = 0; k < 3; k++) f.tables.push_back(random_table(f, 12));
    env.stuck_run = 32;
    setup(f, 3000);
    env.stim.fill_noise(rng, 6000);
    env.stim.set_valid(3, from, from + 9, ValidOffPhase);
    env.stim.set_valid(7, from + 20, from + 22, ValidMissing);
    env.stim.set_valid(9, from + 30, from + 30, ValidBoth);
    env.stim.set_stuck(12, from, from + 60, 1234);
    env.stim.set_saturating(17, from + 5, from + 25);
    env.stim.set_overrange(21, from + 40, from + 41);
    env.stim.set_valid(50, from, from + 100, ValidOffPhase);
    foreach (w0[k]) void'(env.plan_trigger(w0[k]));
    env.evaluate();
    if (env.lines[0].exp_flags != 16'((1 << FlagChannelSat) | (1 << FlagChannelFault)))
      nbf_log::error($sformatf("adc_faults: line 0 planned flags 0x%04h", env.lines[0].exp_flags));
    if (env.lines[1].excluded[31:0] != 32'h0000_1288 || env.lines[1].exp_flags != 0)
      nbf_log::error($sformatf(
                     "adc_faults: line 1 planned exclusion 0x%08h flags 0x%04h",
                     env.lines[1].excluded[31:0],
                     env.lines[1].exp_flags
                     ));
    if (env.lines[2].excluded != 0 || env.lines[2].exp_flags != 0)
      nbf_log::error("adc_faults: line 2 planned with exclusions or flags");
    env.run();
    env.finish();
  endtask
  // A long stall of the stream drops the rest of a line
  task truncation();
    int len = 512;
    int w0[2] = '{40, 40 + 512 + Gap + 800};
    nbf_frame f;
    if (!require(16, 2)) return;
    f = new_frame(1, 1'b0, 0, NCH, len);
    f.tables.push_back(random_table(f, 16));
    setup(f, 3000);
    env.stim.fill_noise(rng, 6000);
    foreach (w0[k]) void'(env.plan_trigger(w0[k]));
    env.sink.stall_first = w0[0] + Lag + 100;
    env.sink.stall_last  = w0[0] + Lag + 500;
    env.evaluate();
    env.lines[0].exp_flags[FlagTruncated] = 1'b1;
    env.lines[0].check_data = 1'b1;
    if (env.lines[1].exp_flags != 0 || env.lines[0].exp_flags != 16'(1 << FlagTruncated))
      nbf_log::error("truncation: planned flags");
    env.run(1'b0);
    if (!env.model_only && (env.lines[0].beats_seen < 80 || env.lines[0].beats_seen > 140))
      nbf_log::error($sformatf(
                     "truncation: %0d beats delivered before the stall, expected about 100 plus the FIFO",
                     env.lines[0].beats_seen
                     ));
    env.finish();
  endtask

  // The watchdog retires pending lines until a trigger comes, then a stop ends the frame
  task watchdog();
    int len = 128;
    int commit_at = 100;
    int period = 300;
    nbf_frame f;
    if (!require(16, 2)) return;
    f = new_frame(1, 1'b0, 0, 16, len);
    for (int k = 0; k < 3; k++) f.tables.push_back(random_table(f, 6));
    env.watchdog = period;
    setup(f, 2500, 1'b0);
    env.stim.fill_noise(rng, 6000);
    env.plan_frame_commit(commit_at, f);
    void'(env.plan_retire(commit_at + period));
    void'(env.plan_retire(commit_at + 2 * period));
    void'(env.plan_trigger(commit_at + 2 * period + period / 2));
    env.plan_write(commit_at + 2 * period + period / 2 + 100, RegCtrl, 32'h5);
    env.evaluate();
    if (env.lines[2].table_index != 2 || env.lines[2].exp_flags != 0)
      nbf_log::error("watchdog: planned line");
    env.run();
    env.finish();
  endtask

  // Register reset values, access errors, byte strobes, line status and the interrupt
  task registers();
    bit [11:0] addr[18] = '{
        RegId,
        RegVersion,
        RegCtrl,
        RegStatus,
        RegFrameBase,
        RegFrameStride,
        RegFrameLines,
        RegFrameMode,
        RegFrameLength,
        RegStuckRun,
        RegWatchdog,
        RegOutShift,
        RegChEnableLo,
        RegChEnableHi,
        RegIrqStatus,
        RegIrqEnable,
        RegLastStatus,
        RegErrLogStatus
    };
    bit [31:0] reset_value[18] = '{
        IdValue,
        VersionValue,
        32'h0,
        32'h0,
        32'h0,
        32'h0,
        32'h1,
        32'h0040_0002,
        32'd1024,
        32'd256,
        32'h1_0000,
        32'd4,
        32'hFFFF_FFFF,
        32'hFFFF_FFFF,
        32'h0,
        32'h0,
        32'h0,
        32'h0
    };
    bit [11:0] unmapped[5] = '{12'h038, 12'h048, 12'h0D0, 12'h200, 12'hFFC};
    bit [31:0] value;
    int len = 100;
    nbf_frame f;

    // Reset values
    foreach (addr[k]) env.apb.check(addr[k], reset_value[k]);
    for (int k = 0; k < 8; k++) env.apb.check(12'(RegLastSatLo + 4 * k), 32'h0);
    for (int k = 0; k < NumCounters; k++) env.apb.check(12'(RegCntBase + 4 * k), 32'h0);
    env.apb.check(RegCurrent, 32'h0);
    env.apb.check(RegLastInfo, 32'h0);
    env.apb.check(RegCounterClear, 32'h0);
    for (int k = 0; k < 64; k++)
      env.apb.check(12'(RegCoefBase + 4 * k), k % 4 == 1 ? 32'd4096 : 32'd0, 32'h3FFF);

    // Read-only and unmapped
    env.apb.write(RegId, 32'h1234_5678, 4'hF, 1'b1);
    env.apb.check(RegId, IdValue);
    env.apb.write(RegStatus, 32'hFFFF_FFFF, 4'hF, 1'b1);
    env.apb.check(RegStatus, 32'h0);
    foreach (unmapped[k]) begin
      env.apb.write(unmapped[k], 32'hFFFF_FFFF, 4'hF, 1'b1);
      env.apb.read(unmapped[k], value, 1'b1);
    end

    // Byte strobes and ignored address bits
    env.apb.write(RegFrameBase, 32'h1234_5678, 4'b0101);
    env.apb.check(RegFrameBase, 32'h0034_0078);
    env.apb.write(RegFrameBase | 12'h3, 32'hAB00_0000, 4'b1000);
    env.apb.check(RegFrameBase | 12'h2, 32'hAB34_0078);

    // One line, its status and the line-done interrupt
    f = new_frame(1, 1'b0, 0, 16, len);
    f.tables.push_back(random_table(f, 6));
    env.apb.write(RegIrqEnable, 32'h1);
    setup(f, 1500);
    env.stim.fill_noise(rng, 6000);
    void'(env.plan_trigger(40));
    env.evaluate();
    env.expect_clean();
    if (env.apb_vif.irq !== 1'b0) nbf_log::error("irq_o set before any line");
    env.run(1'b0);
    if (!env.model_only) begin
      env.apb.check(RegLastStatus, 32'h0000_0000);
      env.apb.check(RegLastInfo, 32'(len), 32'h7FFF);
      env.apb.check(RegCntBase, 32'd1);
      env.apb.check(12'(RegCntBase + 4), 32'd0);
      env.apb.check(RegIrqStatus, 32'h1, 32'h1);
      if (env.apb_vif.irq !== 1'b1) nbf_log::error("irq_o low with LINE_DONE set and enabled");
      env.apb.write(RegIrqStatus, 32'h1);
      env.apb.check(RegIrqStatus, 32'h0, 32'h1);
      repeat (2) @(env.ctl.cb);
      if (env.apb_vif.irq !== 1'b0) nbf_log::error("irq_o still high after LINE_DONE was cleared");
      env.apb.check(RegCurrent, 32'd1, 32'hFFFF);
      env.apb.write(RegCounterClear, 32'h1);
      env.apb.check(RegCntBase, 32'd0);
    end
    env.finish();
  endtask

  // Triggers in phase 0 and phase 1, a split pulse in one period and a level held across two
  task trigger_phase();
    int len = 160;
    int w0 = 40;
    int spacing = len + Gap + 60;
    nbf_frame f;
    if (!require(16, 2)) return;
    f = new_frame(1, 1'b0, 0, NCH, len);
    for (int k = 0; k < 3; k++) f.tables.push_back(random_table(f, 12));
    env.mem.latency = 24;
    setup(f, 7 * spacing + 1200);
    env.stim.fill_noise(rng, 6000);

    // Plain one-cycle pulses
    void'(env.plan_trigger(w0, 1'b0));
    void'(env.plan_trigger(w0 + spacing, 1'b1));

    // Two pulses in the same period, high on both sampling edges with a low between them
    void'(env.plan_trigger(w0 + 2 * spacing, 1'b0));
    env.trig.width_of[env.stim.trig_index.size()-1] = 2;
    env.trig.split_of[env.stim.trig_index.size()-1] = 1'b1;

    // A level that rises in phase 1 and is still high in the next period
    void'(env.plan_trigger(w0 + 3 * spacing, 1'b1));
    env.trig.width_of[env.stim.trig_index.size()-1] = 2;

    // A long level, then a line exactly one period after its neighbour's end
    void'(env.plan_trigger(w0 + 4 * spacing, 1'b0));
    env.trig.width_of[env.stim.trig_index.size()-1] = 5;
    void'(env.plan_trigger(w0 + 4 * spacing + len + Gap, 1'b1));
    void'(env.plan_trigger(w0 + 5 * spacing + len + Gap, 1'b0));
    go();
  endtask

  // A commit while a line of the old frame runs discards the next table of that frame
  task commit_between_lines();
    int len_a = 400;
    int len_b = 300;
    int w0[6];
    int commit_b;
    int commit_c;
    nbf_frame a;
    nbf_frame b;
    nbf_frame c;
    if (!require(16, 2)) return;
    a = new_frame(1, 1'b0, 0, NCH, len_a);
    for (int k = 0; k < 3; k++) a.tables.push_back(random_table(a, 10));
    b = new_frame(0, 1'b1, 0, NCH, len_b);
    for (int k = 0; k < 2; k++) b.tables.push_back(random_table(b, 14));
    c = new_frame(1, 1'b1, 0, NCH, len_a);
    for (int k = 0; k < 2; k++) c.tables.push_back(random_table(c, 8));
    env.mem.latency = 32;
    setup(a, 4200);
    env.place_frame(b);
    env.place_frame(c);
    env.stim.fill_noise(rng, 6000);

    // A1 runs and A2 is fetched and good when B is committed
    w0[0] = 40;
    w0[1] = w0[0] + len_a + Gap;
    commit_b = w0[1] + Lag - Gap + 160;
    w0[2] = commit_b + 40;
    void'(env.plan_trigger(w0[0]));
    void'(env.plan_trigger(w0[1], 1'b1));
    env.plan_frame_commit(commit_b, b);
    void'(env.plan_trigger(w0[2]));

    // B1 is triggered but has not swapped when C is committed, so it keeps B
    w0[3] = w0[2] + len_b + Gap;
    commit_c = w0[3] + 30;
    w0[4] = w0[3] + len_b + Gap;
    w0[5] = w0[4] + len_a + Gap + 40;
    void'(env.plan_trigger(w0[3]));
    env.plan_frame_commit(commit_c, c);
    void'(env.plan_trigger(w0[4], 1'b1));
    void'(env.plan_trigger(w0[5]));
    env.evaluate();
    env.expect_clean();
    if (env.lines[2].table_addr != b.base || env.lines[3].table_addr != b.base + b.stride
        || env.lines[4].table_addr != c.base || env.lines[5].table_addr != c.base + c.stride)
      nbf_log::error("commit_between_lines: planned table addresses");
    env.run();
    env.finish();
  endtask

  // Triggers in consecutive periods while the next table is in its CRC check
  task trigger_during_crc();
    int len = 100;
    int offset[4] = '{-1, 0, 1, 2};
    bit phase[4] = '{1'b0, 1'b1, 1'b0, 1'b1};
    int w0 = 40;
    int hold;
    int count = 2 * $size(offset) + 2;
    nbf_frame f;
    if (!require(16, 2)) return;
    f = new_frame(1, 1'b0, 0, NCH, len);
    for (int k = 0; k < count; k++) f.tables.push_back(random_table(f, 8));

    // Tables 2 KB apart, so that the bursts issued before a header arrives never read the held
    // word of the next table and release it early
    f.stride = 32'h800;
    env.mem.latency = 24;
    setup(f, 5 * (Lag + 200) + 1200);
    env.stim.fill_noise(rng, 6000);
    void'(env.plan_trigger(w0));

    // The last word of the next table is held to a known period, then two triggers
    // straddle the few cycles of its check
    foreach (offset[k]) begin
      nbf_line running = env.lines[$];
      bit [31:0] next_addr = f.base + f.stride * 32'(env.table_index);
      int words = f.tables[env.table_index].word_count();
      hold = running.w0 + Lag - Gap + 120;
      env.mem.hold_index[next_addr+32'(8*(words-1))] = hold;
      void'(env.plan_trigger(hold + offset[k], phase[k]));
      void'(env.plan_trigger(hold + offset[k] + 1, phase[k] | k[1]));
    end
    env.evaluate();
    foreach (env.lines[j]) begin
      bit [15:0] expected = j % 2 == 1 ? 16'((1 << FlagAborted) | (1 << FlagEmpty)) : 16'd0;
      if (env.lines[j].exp_flags != expected)
        nbf_log::error(
            $sformatf("trigger_during_crc: line %0d planned flags 0x%04h", j, env.lines[j].exp_flags
            ));
    end
    env.run();
    env.finish();
  endtask

  // A fetch that cannot finish is cancelled at its trigger and the next one starts at once
  task cancel_at_trigger();
    int len = 300;
    int w0[3];
    int drain = 4 * 64 / 2;
    int large_periods;
    longint trigger_cycle;
    longint request_cycle;
    nbf_frame f;
    nbf_table_spec head_table;
    nbf_table_spec slow_table[2];
    if (!require(16, 2)) return;
    f = new_frame(1, 1'b0, 0, 16, len);
    head_table = random_table(f, 8);
    slow_table[0] = random_table(f, 512, 1500, 6000, 40);
    slow_table[1] = random_table(f, 512, 1500, 6000, 40);
    f.tables.push_back(head_table);
    f.tables.push_back(slow_table[0]);
    f.tables.push_back(slow_table[1]);
    f.stride = 32'h8000;
    large_periods = (slow_table[0].word_count() + 1) / 2;
    setup(f, 300 + 2 * large_periods + 2 * len + 1400);
    env.stim.fill_noise(rng, 6000);

    // Line 1 is triggered long before its large table can arrive
    w0[0] = 40;
    w0[1] = w0[0] + Lag - Gap + 300;
    if (2 * large_periods - 2 * 300 <= 2 * (Lag - Gap) + 64)
      nbf_log::error("cancel_at_trigger: table too head_table to be cancelled");

    // Line 2 is placed so that its table arrives in time only if the fetch starts at line 1's trigger
    w0[2] = w0[1] + drain + large_periods + 20 - (Lag - Gap) + 60;
    foreach (w0[k]) void'(env.plan_trigger(w0[k]));
    env.lines[1].table_not_ready = 1'b1;
    env.evaluate();
    if (env.lines[0].exp_flags != 0 || env.lines[2].exp_flags != 0
        || env.lines[1].exp_flags != 16'(1 << FlagNotReady))
      nbf_log::error("cancel_at_trigger: planned flags");
    env.run(1'b0);

    // The new fetch may wait for one of the four outstanding bursts of the cancelled one to
    // finish, which takes up to a read latency and a burst
    trigger_cycle = env.adc.base + 2 * longint'(w0[1]);
    request_cycle = env.mem.ar_at.exists(f.base + 2 * f.stride) ? env.mem.ar_at[f.base+2*f.stride] :
        -1;
    nbf_log::info($sformatf(
                  "cancel_at_trigger: table 2 requested %0d cycles after line 1's trigger",
                  request_cycle - trigger_cycle
                  ));
    if (request_cycle < trigger_cycle
        || request_cycle > trigger_cycle + 2 * longint'(env.mem.latency) + 16)
      nbf_log::error($sformatf(
                     "cancel_at_trigger: table 2 requested at cycle %0d, trigger at %0d",
                     request_cycle,
                     trigger_cycle
                     ));
    env.finish();
  endtask

  // The stream stalls across many line ends and every end of line still comes out once
  task long_stall();
    int len = 20;
    int spacing = 160;
    int stalled = 14;
    int w0 = 40;
    nbf_frame f;
    if (!require(16, 2)) return;
    f = new_frame(1, 1'b0, 0, NCH, len);
    for (int k = 0; k < 3; k++) f.tables.push_back(random_table(f, 2));
    env.mem.latency = 16;
    setup(f, stalled * spacing + 2200);
    env.stim.fill_noise(rng, 6000);
    for (int k = 0; k < stalled + 1; k++) begin
      void'(env.plan_trigger(w0, k[0]));
      w0 += k == stalled - 1 ? 400 : spacing;
    end
    env.sink.stall_first = env.lines[0].w0 + Lag - 20;
    env.sink.stall_last  = env.lines[stalled-1].w0 + Lag + len + 200;
    env.evaluate();
    env.expect_clean();

    // Line 0 fits in the output FIFO, line 1 fills it and every later data beat meets waiting records
    env.lines[0].check_data = 1'b1;
    for (int k = 1; k < stalled; k++) begin
      env.lines[k].exp_flags[FlagTruncated] = 1'b1;
      env.lines[k].check_data = 1'b1;
    end
    env.run(1'b0);
    if (!env.model_only) begin
      for (int k = 2; k < stalled; k++)
      if (env.lines[k].beats_seen != 0)
        nbf_log::error($sformatf(
                       "long_stall: line %0d delivered %0d beats while records waited",
                       k,
                       env.lines[k].beats_seen
                       ));
      if (env.sb.eol_beats != stalled + 1)
        nbf_log::error(
            $sformatf(
            "long_stall: %0d end-of-line beats for %0d triggers", env.sb.eol_beats, stalled + 1));
    end
    env.finish();
  endtask

  // Release the stream just before a line's first beat while end-of-line records still wait
  task stall_release();
    int len = 24;
    int spacing = 160;
    int stalled = 8;
    int w0 = 40;
    int target;
    longint latency;
    nbf_frame f;
    if (!require(16, 2)) return;
    f = new_frame(1, 1'b0, 0, NCH, len);
    for (int k = 0; k < 3; k++) f.tables.push_back(random_table(f, 2));
    env.mem.latency = 16;
    setup(f, (stalled + 4) * spacing + 1600);
    env.stim.fill_noise(rng, 6000);

    // A free line to measure the trigger to first beat latency, then the stalled lines
    void'(env.plan_trigger(w0));
    w0 += 300;
    for (int k = 0; k < stalled + 2; k++) begin
      void'(env.plan_trigger(w0));
      w0 += spacing;
    end
    target = 1 + stalled;
    env.sink.stall_first = env.lines[1].w0 + Lag - 20;
    env.sink.stall_last = 32'h3FFF_FFFF;
    env.evaluate();
    env.expect_clean();
    env.lines[0].check_data = 1'b1;
    for (int k = 2; k <= target; k++) begin
      env.lines[k].exp_flags[FlagTruncated] = 1'b1;
      env.lines[k].check_data = 1'b1;
    end

    // The release point is set from the measured latency once the free line is out
    fork
      begin
        longint first_beat;
        wait (env.adc.started);
        while (env.lines[0].beats_seen == 0) @(env.adc.tick);
        first_beat = env.adc.cycle;
        latency = first_beat - (env.adc.base + 2 * longint'(env.lines[0].w0));
        env.sink.stall_last = int'((env.adc.base + 2 * longint'(env.lines[target].w0) + latency
                                    - env.adc.base) / 2) - 3;
        nbf_log::info($sformatf(
                      "stall_release: first beat %0d cycles after the trigger, release at index %0d",
                      latency,
                      env.sink.stall_last + 1
                      ));
      end
    join_none
    env.run(1'b0);
    if (!env.model_only && env.lines[target].beats_seen != 0)
      nbf_log::error($sformatf(
                     "stall_release: line %0d delivered %0d beats behind waiting records",
                     target,
                     env.lines[target].beats_seen
                     ));
    env.finish();
  endtask

  // Channels disabled by software are excluded from the gain, then every channel is disabled
  task sw_disable_gain();
    int len = 320;
    int w0[3];
    bit [63:0] mask = '1;
    int disabled = 0;
    nbf_frame f;
    if (!require(64, 4)) return;
    f = new_frame(2, 1'b0, 0, 64, len);
    for (int k = 0; k < 3; k++) f.tables.push_back(random_table(f, 16, 200, 7400, 50, 60));

    // Line 1 starts every channel late, so its first beats have no active channel
    for (int b = 0; b < 4; b++)
      for (int i = 0; i < 64; i++) f.tables[1].start[b][i] = 20 + rng.range(0, 60);
    while (disabled < 16) begin
      int c = rng.range(0, 63);
      if (mask[c]) begin
        mask[c] = 1'b0;
        disabled++;
      end
    end
    env.ch_enable = mask;
    setup(f, 3200);
    env.stim.fill_noise(rng, 6000);
    w0[0] = first_trigger(f.tables[0]);
    w0[1] = w0[0] + len + Gap + 200;
    w0[2] = w0[1] + len + Gap + 200;
    void'(env.plan_trigger(w0[0]));

    // All channels off for line 1, back on for line 2, written between the swaps
    env.ch_enable = '0;
    env.plan_write(w0[0] + Lag, RegChEnableLo, 32'h0);
    env.plan_write(w0[0] + Lag, RegChEnableHi, 32'h0);
    void'(env.plan_trigger(w0[1], 1'b1));
    env.ch_enable = '1;
    env.plan_write(w0[1] + Lag, RegChEnableLo, 32'hFFFF_FFFF);
    env.plan_write(w0[1] + Lag, RegChEnableHi, 32'hFFFF_FFFF);
    void'(env.plan_trigger(w0[2]));
    env.evaluate();
    if (env.lines[0].exp_flags != 0 || env.lines[0].excluded != ~mask || env.lines[2].exp_flags != 0)
      nbf_log::error("sw_disable_gain: planned lines 0 and 2");
    if (env.lines[1].exp_flags != 16'(1 << FlagNoChannels))
      nbf_log::error($sformatf(
                     "sw_disable_gain: line 1 planned flags 0x%04h", env.lines[1].exp_flags));
    env.lines[1].check_data = 1'b1;
    begin
      int quiet = 0;
      int flagged = 0;
      foreach (env.lines[1].exp_data[n]) begin
        if (env.lines[1].exp_data[n] != 0) nbf_log::error("sw_disable_gain: nonzero planned beat");
        if (env.lines[1].exp_user[n][2]) flagged++;
        else quiet++;
      end
      if (quiet == 0 || flagged == 0)
        nbf_log::error(
            $sformatf(
            "sw_disable_gain: %0d beats before the first start, %0d flagged", quiet, flagged));
    end
    env.run();
    env.finish();
  endtask

  // One channel off phase from before the enable, the lock follows the other channels
  task lock_majority();
    int len = 256;
    int odd;
    int w0[2];
    int off_until = 30;
    bit [31:0] value;
    nbf_frame f;
    if (!require(16, 2)) return;
    odd = rng.range(0, NCH - 1);
    f   = new_frame(1, 1'b0, 0, NCH, len);
    for (int k = 0; k < 2; k++) f.tables.push_back(random_table(f, 12));
    env.adc.lead_off_phase[odd] = 1'b1;
    setup(f, 2600);
    env.stim.fill_noise(rng, 6000);
    env.stim.set_valid(odd, 0, off_until, ValidOffPhase);

    // Line 0 swaps after the faulty periods and excludes the channel, line 1 takes it back
    w0[0] = off_until + 20;
    w0[1] = w0[0] + len + Gap + 400;
    foreach (w0[k]) void'(env.plan_trigger(w0[k], k[0]));
    env.evaluate();
    env.expect_clean();
    if (env.lines[0].excluded != 64'(1) << odd || env.lines[1].excluded != 0)
      nbf_log::error("lock_majority: planned exclusions");

    // Only the odd channel is excluded from the line that closes first
    fork
      begin
        env.adc.wait_index(env.lines[0].window_end + 40);
        env.apb.read(RegLastSatLo + 12'h18, value);
        if (value != 32'(64'(1) << odd))
          nbf_log::error(
              $sformatf(
              "lock_majority: LAST_EXCL_LO 0x%08h after line 0, channel %0d off phase", value, odd
              ));
        env.apb.read(RegLastSatLo + 12'h10, value);
        if (value != 32'h0)
          nbf_log::error($sformatf("lock_majority: LAST_MIS_LO 0x%08h after line 0", value));
      end
    join_none
    env.run();
    env.finish();
  endtask

  // The largest table from an aligned base, packed behind another and from 0x0FF8
  task fetch_time();
    int len = 2600;
    int words = 0;
    int w0[3];
    int commit_at;
    bit [31:0] bases[3];
    string names[3] = '{"512-byte aligned", "packed", "base 0x0FF8"};
    nbf_frame a;
    nbf_frame b;
    if (!require(64, 4)) return;
    a = new_frame(2, 1'b0, 0, 64, len);
    a.base = 32'h0020_0000;
    for (int k = 0; k < 3; k++) a.tables.push_back(random_table(a, 512, 1500, 6000, 50));
    words = a.tables[0].word_count();
    a.stride = 32'(8 * words);
    b = new_frame(2, 1'b0, 0, 64, 256);
    b.base = 32'h0000_0FF8;
    b.stride = a.stride;

    // The second table keeps the fetch after line 2 away from the measured addresses
    for (int k = 0; k < 2; k++) b.tables.push_back(random_table(b, 512, 1500, 6000, 50));
    if (words != 4866) nbf_log::error($sformatf("fetch_time: table has %0d words", words));
    env.mem.latency = 64;
    setup(a, 3 * len + 2 * Lag + 1600);
    env.place_frame(b);
    env.stim.fill_noise(rng, 6000);

    // Each large fetch runs under a line of 2,600 samples
    w0[0] = first_trigger(a.tables[0]);
    w0[1] = w0[0] + len + Gap;
    commit_at = w0[1] + 100;
    w0[2] = w0[1] + len + Gap + 100;
    void'(env.plan_trigger(w0[0]));
    void'(env.plan_trigger(w0[1], 1'b1));
    env.plan_frame_commit(commit_at, b);
    void'(env.plan_trigger(w0[2]));
    env.evaluate();
    env.expect_clean();
    env.run(1'b0);

    bases[0] = a.base;
    bases[1] = a.base + a.stride;
    bases[2] = b.base;
    foreach (bases[k]) begin
      longint cycles = env.mem.fetch_cycles(bases[k], words);
      nbf_log::info($sformatf(
                    "fetch_time: %s table at 0x%08h fetched in %0d sample periods",
                    names[k],
                    bases[k],
                    cycles / 2
                    ));
      if (cycles < 0 || cycles / 2 >= 2500)
        nbf_log::error(
            $sformatf(
            "fetch_time: %s table at 0x%08h took %0d sample periods", names[k], bases[k], cycles / 2
            ));
    end
    env.finish();
  endtask

  // Interpolator and beam output exactly at their negative limits, which are not saturation
  task negative_full_scale();
    int len = 256;
    int w0 = 60;
    int peaks[3] = '{40, 110, 190};
    int edge_beats = 0;
    nbf_frame f;
    nbf_table_spec t;
    if (!require(16, 2)) return;
    f = new_frame(1, 1'b0, 0, 16, len);
    t = new(1, 1'b0, 0, 16, 0);
    for (int b = 0; b < 2; b++) begin
      for (int i = 0; i < 16; i++) begin
        t.tau0[b][i]   = 16 * 8 + 8;
        t.weight[b][i] = 2048;
      end
    end
    f.tables.push_back(t);

    // Taps summing to 8193/4096 turn four samples of -8191 into y = -16384. Sixteen such lanes
    // at weight 2048 and an output shift of 3 give exactly -32768.
    env.coef[4*8+0] = 2048;
    env.coef[4*8+1] = 2048;
    env.coef[4*8+2] = 2048;
    env.coef[4*8+3] = 2049;
    env.out_shift = 3;
    setup(f, 1500);
    for (int i = 0; i < env.stim.nper; i++) begin
      int v = rng.range(-100, 100);
      for (int c = 0; c < NCH; c++) env.stim.set_sample(i, c, v);
    end
    foreach (peaks[k]) begin
      int at = w0 + peaks[k] + 8;
      for (int c = 0; c < NCH; c++) begin
        for (int d = -1; d <= 2; d++) env.stim.set_sample(at + d, c, -8191);
      end
    end
    void'(env.plan_trigger(w0));
    env.evaluate();
    env.expect_clean();

    // The plan must reach the limit in both beams, or the test proves nothing
    foreach (env.lines[0].exp_data[n]) begin
      if (env.lines[0].exp_data[n][31:0] == {16'h8000, 16'h8000}) edge_beats++;
    end
    if (edge_beats != $size(peaks))
      nbf_log::error($sformatf(
                     "negative_full_scale: %0d planned beats at -32768, expected %0d",
                     edge_beats,
                     $size(peaks)
                     ));
    env.run();
    env.finish();
  endtask

  // Commits swept cycle by cycle across the fetch start that follows each table swap
  task commit_at_fetch_start();
    int len = 32;
    int rounds = 24;
    int w0 = 40;
    int commit_index[$];
    bit commit_late[$];
    int old_fetched = 0;
    nbf_frame f[$];
    if (!require(16, 2)) return;
    for (int r = 0; r <= rounds; r++) begin
      nbf_frame fr = new_frame(1, 1'b0, 0, NCH, len);
      for (int k = 0; k < 2; k++) fr.tables.push_back(random_table(fr, 4));
      f.push_back(fr);
    end
    env.mem.latency = 16;
    setup(f[0], rounds * (Lag + 40) + 1200);
    for (int r = 1; r <= rounds; r++) env.place_frame(f[r]);
    env.stim.fill_noise(rng, 6000);

    // Line r runs table 0 of frame r, whose table 1 starts to load when line r swaps.
    // The commit of frame r + 1 moves by one clock cycle from round to round.
    for (int r = 0; r < rounds; r++) begin
      int at = w0 + Lag - Gap - 3 + r / 2;
      int earliest;
      void'(env.plan_trigger(w0, 1'b0));
      env.plan_write(w0 + 20, RegFrameBase, f[r+1].base);
      env.plan_write(w0 + 20, RegFrameStride, f[r+1].stride);
      env.plan_write(w0 + 20, RegFrameLines, 32'(f[r+1].lines));
      env.plan_write(w0 + 20, RegFrameMode, env.mode_word(f[r+1]));
      env.plan_write(w0 + 20, RegFrameLength, 32'(f[r+1].length));
      env.plan_commit(f[r+1]);
      commit_index.push_back(at);
      commit_late.push_back(r % 2 == 1);
      earliest = at + fetch_periods(f[r+1].tables[0]) - (Lag - Gap) + 20;
      w0 = at + 20;
      if (w0 < earliest) w0 = earliest;
    end
    void'(env.plan_trigger(w0, 1'b0));
    env.evaluate();
    env.expect_clean();

    fork
      foreach (commit_index[r]) begin
        env.adc.wait_index(commit_index[r]);
        if (commit_late[r]) @(env.apb.vif.cb);
        env.write_ctrl(1);
      end
    join_none
    env.run(1'b0);

    // Early commits stop table 1 before its first burst and late ones after it, so a
    // sweep that passes the fetch start sees both
    for (int r = 0; r < rounds; r++) begin
      if (env.mem.ar_at.exists(f[r].base + f[r].stride)) old_fetched++;
    end
    nbf_log::info($sformatf(
                  "commit_at_fetch_start: table 1 requested in %0d of %0d rounds", old_fetched, rounds
                  ));
    if (old_fetched == 0 || old_fetched == rounds)
      nbf_log::error("commit_at_fetch_start: the commits do not straddle the fetch start");
    env.finish();
  endtask
endclass
