// Line queue and end-of-line tests at the top level
class nbf_tests_line extends nbf_tests_errors;

  // Line queue occupancy seen during a run
  int queue_peak;
  bit queue_watching;

  function new(nbf_env env);
    super.new(env);
  endfunction

  virtual task run_extra(string name, output bit found);
    found = 1'b1;
    case (name)
      "queue_worst": queue_worst();
      "length_zero": length_zero();
      default: super.run_extra(name, found);
    endcase
  endtask

  task watch_queue();
    queue_peak = 0;
    queue_watching = 1'b1;
    while (queue_watching) begin
      @(env.taus.vif.cb);
      if (int'(env.taus.vif.cb.line_queue_count) > queue_peak)
        queue_peak = int'(env.taus.vif.cb.line_queue_count);
    end
  endtask

  // FRAME_LENGTH 0 runs as 1, so every line closes its window and the queue keeps moving
  task length_zero();
    nbf_frame f;
    int w0;
    if (!require(16, 2)) return;
    f = new_frame(1, 1'b0, 0, 16, 0);
    f.tables.push_back(random_table(f, 4));
    f.tables.push_back(random_table(f, 4));
    setup(f, 4 * 600 + 1200);
    env.stim.fill_noise(rng, 6000);
    w0 = first_trigger(f.tables[0]);
    for (int k = 0; k < 4; k++) begin
      void'(env.plan_trigger(w0, k[0]));
      w0 += 600;
    end
    go();
  endtask

  // The queue at its worst: WATCHDOG = 1 while a line of MAX_LEN runs, then triggers at the
  // shortest periods, each followed by retirements, with the stream stalled throughout.
  task queue_worst();
    int len = MaxLen;
    int burst = 8;
    int packed_lines = 34;
    int split_lines = 30;
    int x;
    int t;
    int e;
    int f2_at;
    int last_burst;
    int first_open;
    nbf_frame f;
    nbf_frame f2;
    if (!require(16, 2)) return;
    f = new_frame(1, 1'b0, 0, 16, len);
    f.tables.push_back(random_table(f, 8));
    f2 = new_frame(1, 1'b0, 0, 16, 64);
    f2.tables.push_back(random_table(f2, 4));
    env.mem.latency = 16;
    x = first_trigger(f.tables[0]);

    // Line X runs long, and the watchdog retires one line per period from x + GAP on. The write
    // lands inside the GAP periods after the trigger, so its exact cycle does not matter.
    e = x + 600 + burst - 1 + (Gap + 1) * packed_lines + (Gap + 2) * split_lines;
    f2_at = e + Lag + 60 + 450;
    setup(f, f2_at + 200 + 64 + 2 * Lag + 600);
    env.stim.fill_noise(rng, 6000);
    void'(env.plan_trigger(x));
    env.plan_write(x + 2, RegWatchdog, 32'd1);
    t = x + 600;
    for (int r = x + Gap; r < t; r++) void'(env.plan_retire(r));

    // Triggers in consecutive periods: every line but the last is empty
    for (int k = 0; k < burst; k++) void'(env.plan_trigger(t + k));
    t += burst - 1;
    first_open = env.lines.size() - 1;

    // Non-empty lines of length 1 at the shortest spacing, one retirement between each pair
    for (int k = 0; k < packed_lines; k++) begin
      void'(env.plan_retire(t + Gap));
      t += Gap + 1;
      void'(env.plan_trigger(t));
    end

    // A retirement and an empty line after every line, so each entry carries both runs
    for (int k = 0; k < split_lines; k++) begin
      void'(env.plan_retire(t + Gap));
      void'(env.plan_trigger(t + Gap + 1));
      t += Gap + 2;
      void'(env.plan_trigger(t));
    end
    if (t != e) nbf_log::error("queue_worst: plan length");
    last_burst = env.lines.size() - 1;
    env.plan_write(e + 2, RegWatchdog, 32'd0);

    // The stream stalls from just before the first data beat until the last burst line is computed
    env.sink.stall_first = x + Lag - 20;
    env.sink.stall_last  = e + Lag + 60;

    // A clean line of a new frame once the stream has drained
    env.place_frame(f2);
    env.plan_frame_commit(f2_at, f2);
    void'(env.plan_trigger(f2_at + 200));

    env.evaluate();
    if (env.lines[0].exp_flags != 16'(1 << FlagAborted) || !env.lines[0].valid)
      nbf_log::error($sformatf("queue_worst: line 0 planned flags 0x%04h", env.lines[0].exp_flags));
    if (env.lines[$].exp_flags != 0 || !env.lines[$].valid)
      nbf_log::error($sformatf("queue_worst: last line planned flags 0x%04h", env.lines[$].exp_flags
                     ));

    // Line X fills the output FIFO and is truncated. Its retired and empty runs leave as exact
    // records. Later records are merged behind the full status queue, so only their count and
    // order are checked, and none of their data beats may pass while records wait.
    env.lines[0].exp_flags[FlagTruncated] = 1'b1;
    env.lines[0].check_data = 1'b1;
    for (int j = first_open; j <= last_burst; j++) begin
      env.lines[j].dont_care = '1;
      env.lines[j].valid = 1'b0;
    end

    fork
      watch_queue();
    join_none
    env.run(1'b0);
    queue_watching = 1'b0;
    if (!env.model_only) begin
      nbf_log::info($sformatf(
                    "queue_worst: %0d lines, line queue peak %0d of %0d entries",
                    env.lines.size(),
                    queue_peak,
                    LineQueueDepth
                    ));
      if (queue_peak > 30)
        nbf_log::error($sformatf("queue_worst: line queue held %0d entries, bound 30", queue_peak));
      if (queue_peak < 28)
        nbf_log::error(
            $sformatf(
            "queue_worst: line queue peak %0d, the plan should bring it to 28 or more", queue_peak
            ));
      if (env.sb.eol_beats != env.lines.size())
        nbf_log::error(
            $sformatf(
            "queue_worst: %0d end-of-line beats for %0d lines", env.sb.eol_beats, env.lines.size()
            ));
    end
    env.finish();
  endtask

endclass
