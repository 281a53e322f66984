// Table deadline and fetch start tests at the top level
class nbf_tests_table_time extends nbf_tests_edges;

  function new(nbf_env env);
    super.new(env);
  endfunction

  task run_topic(string name);
    case (name)
      "crc_pair_7": crc_last_words(name, 7, 1'b1);
      "crc_pair_6": crc_last_words(name, 6, 1'b1);
      "crc_pair_5": crc_last_words(name, 5, 1'b1);
      "crc_pair_4": crc_last_words(name, 4, 1'b1);
      "crc_alone_6": crc_last_words(name, 6, 1'b0);
      "fetch_under_triggers": fetch_under_run(name, 1, 1'b0);
      "fetch_under_triggers_2": fetch_under_run(name, 2, 1'b0);
      "fetch_under_retirements": fetch_under_run(name, 1, 1'b1);
      default: nbf_log::error($sformatf("unknown test %s", name));
    endcase
  endtask

  // First request of a burst that starts at addr, -1 if there is none
  function longint first_request(bit [31:0] addr);
    foreach (env.mem.requests[k])
    if (env.mem.requests[k].addr == addr) return env.mem.requests[k].ar_cycle;
    return -1;
  endfunction

  // A held word must be accepted in exactly the cycle it was placed in, so the case is the one
  // meant. Cycles are counted from the start of the plan.
  function void check_accepted(string test, string what, bit [31:0] addr, longint at);
    longint seen = env.mem.delivered_at.exists(
        addr
    ) ? env.mem.delivered_at[addr] - env.adc.base : -1;
    if (seen != at)
      nbf_log::error($sformatf(
                     "%s: %s at 0x%08h accepted in plan cycle %0d, placed in cycle %0d",
                     test,
                     what,
                     addr,
                     seen,
                     at
                     ));
  endfunction

  // One line whose CRC word is accepted lead cycles before the first cycle of its swap period.
  // With pair the last code word is accepted in the cycle before the CRC word, otherwise it
  // comes with the rest of the table, long before.
  task crc_last_words(string test, int lead, bit pair);
    int len = 64;
    int w0 = 40;
    int words;
    longint swap_cycle;
    longint crc_cycle;
    bit [31:0] crc_addr;
    bit [31:0] code_addr;
    nbf_frame f;
    nbf_line ln;
    if (!require(16, 2)) return;
    f = new_frame(1, 1'b0, 0, 16, len);
    f.tables.push_back(random_table(f, 2));

    // A spare table takes the fetch after the line, so the held words are read only once
    f.tables.push_back(random_table(f, 2));
    f.stride = 32'h800;
    words = f.tables[0].word_count();
    if (words != 44) nbf_log::error($sformatf("%s: table has %0d words", test, words));
    env.mem.latency = 4;
    setup(f, w0 + len + int'(Lag) + 700);
    env.stim.fill_noise(rng, 6000);

    // The swap period of the line begins in phase 0 of index w0 + LAG - GAP
    swap_cycle = 2 * longint'(w0 + int'(Lag - Gap));
    crc_cycle = swap_cycle - longint'(lead);
    crc_addr = f.base + 32'(8 * (words - 1));
    code_addr = crc_addr - 32'd8;
    env.mem.hold_cycle[crc_addr] = crc_cycle;
    if (pair) env.mem.hold_cycle[code_addr] = crc_cycle - 1;

    // In time from 6 cycles, late at 4 or fewer. At 5 the line may go either way, so the
    // plan expects it late and the scoreboard takes the valid line if data beats come.
    ln = env.plan_trigger(w0);
    ln.table_not_ready = lead <= 5;
    env.evaluate();
    if (lead == 5) begin
      nbf_decoded d = new();
      bit [63:0] table_words[$];
      bit [1:0] resp[$];
      ln.alt = new ln;
      ln.alt.table_not_ready = 1'b0;
      env.mem.fetch(ln.table_addr, words, table_words, resp);
      env.model.decode(table_words, resp, ln.alt, d);
      env.model.evaluate(ln.alt, d);
      if (ln.alt.exp_flags != 0 || !ln.alt.valid)
        nbf_log::error($sformatf("%s: the line in time planned flags 0x%04h", test, ln.alt.exp_flags
                       ));
    end
    if (ln.exp_flags != (lead <= 5 ? 16'(1 << FlagNotReady) : 16'd0))
      nbf_log::error($sformatf("%s: planned flags 0x%04h", test, ln.exp_flags));
    env.run(1'b0);

    if (!env.model_only) begin
      check_accepted(test, "CRC word", crc_addr, crc_cycle);
      if (pair) begin
        check_accepted(test, "last code word", code_addr, crc_cycle - 1);
      end else begin
        longint code_at = env.mem.delivered_at.exists(
            code_addr
        ) ? env.mem.delivered_at[code_addr] - env.adc.base : crc_cycle;
        if (code_at > crc_cycle - 8)
          nbf_log::error($sformatf(
                         "%s: last code word accepted in plan cycle %0d, not well before the CRC word",
                         test,
                         code_at
                         ));
      end
      if (lead == 5)
        nbf_log::info($sformatf(
                      "%s: CRC word 5 cycles before the swap period, the line ended with flags 0x%04h",
                      test,
                      env.sb.lines[0].seen_flags
                      ));
    end
    env.finish();
  endtask

  // Line A at w0 and line B at w0 + 160, then one-cycle triggers in phase 1 every spacing
  // periods from w0 + 360 to w0 + 599 around A's swap, each emptying the line before, and a
  // last trigger at w0 + 740. With retire, WATCHDOG at 1 retires a line in every period from
  // B's trigger + GAP up to the last trigger instead. B's table fetch must start at A's swap and
  // B must be valid.
  task fetch_under_run(string test, int spacing, bit retire);
    int len = 120;
    int w0 = 40;
    int b_at = w0 + 160;
    int last_at = w0 + 740;
    int words;
    int run_lines;
    longint swap_a;
    longint request;
    bit [15:0] empty = 16'((1 << FlagAborted) | (1 << FlagEmpty));
    bit [15:0] missing = 16'(1 << FlagMissingTrigger);
    nbf_frame f;
    nbf_line line_b;
    if (!require(48, 4)) return;
    f = new_frame(2, 1'b0, 16, 32, len);
    for (int k = 0; k < 2; k++) f.tables.push_back(random_table(f, 6));
    words = f.tables[0].word_count();
    if (words != 186) nbf_log::error($sformatf("%s: table has %0d words", test, words));
    env.mem.latency = 4;
    setup(f, last_at + len + int'(Lag) + 700);
    env.stim.fill_noise(rng, 6000);

    void'(env.plan_trigger(w0));
    line_b = env.plan_trigger(b_at);
    if (retire) begin
      // The write lands within GAP of B's trigger, so the first retirement is at b_at + GAP
      env.plan_write(b_at + 2, RegWatchdog, 32'd1);
      while (env.watchdog_due() < last_at) void'(env.plan_retire_due());
    end else begin
      for (int w = w0 + 360; w < w0 + 600; w += spacing) void'(env.plan_trigger(w, 1'b1));
    end
    run_lines = env.lines.size() - 2;
    void'(env.plan_trigger(last_at));
    if (retire) env.plan_write(last_at + 2, RegWatchdog, 32'd0);
    env.evaluate();

    // A, B, the run, and the last line are planned as the specification gives them
    foreach (env.lines[j]) begin
      bit [15:0] expected = 16'd0;
      if (j >= 2 && j < env.lines.size() - 1) begin
        if (retire) expected = missing;
        else if (j < env.lines.size() - 2) expected = empty;
      end
      if (env.lines[j].exp_flags != expected)
        nbf_log::error($sformatf(
                       "%s: line %0d planned flags 0x%04h, meant 0x%04h",
                       test,
                       j,
                       env.lines[j].exp_flags,
                       expected
                       ));
    end
    if (!line_b.valid || line_b.table_index != 1)
      nbf_log::error($sformatf("%s: line B planned on table %0d", test, line_b.table_index));
    nbf_log::info($sformatf("%s: %0d lines between B and the last trigger", test, run_lines));

    // The retired lines are counted with B, so their end-of-line beats can only follow B's
    // record, one per cycle. Their bound grows by half a period per line.
    if (retire) begin
      for (int j = 2; j < env.lines.size(); j++) begin
        int drained = env.lines[1].deadline + j / 2;
        if (env.lines[j].deadline < drained) env.lines[j].deadline = drained;
      end
    end
    env.run(1'b0);

    if (!env.model_only) begin
      // The fetch of B's table starts when A's table is activated at its swap, and its first
      // request comes 6 to 8 cycles after the first cycle of A's swap period.
      swap_a  = env.adc.base + 2 * longint'(w0 + int'(Lag - Gap));
      request = first_request(f.base + f.stride);
      if (request < 0) nbf_log::error($sformatf("%s: B's table was never requested", test));
      else if (request < swap_a + 6 || request > swap_a + 8)
        nbf_log::error($sformatf(
                       "%s: B's table first requested %0d cycles after A's swap period began",
                       test,
                       request - swap_a
                       ));
      else
        nbf_log::info(
            $sformatf(
            "%s: B's table requested %0d cycles after A's swap period began", test, request - swap_a
            ));
      if (!line_b.eol_seen || line_b.seen_flags != 0 || line_b.beats_seen != len)
        nbf_log::error($sformatf(
                       "%s: line B ended with flags 0x%04h and %0d data beats",
                       test,
                       line_b.seen_flags,
                       line_b.beats_seen
                       ));
    end
    env.finish();
  endtask

endclass
