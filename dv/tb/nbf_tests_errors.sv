// Error cases at their limits at the top level
class nbf_tests_errors extends nbf_tests_faults;

  function new(nbf_env env);
    super.new(env);
  endfunction

  virtual task run_extra(string name, output bit found);
    found = 1'b1;
    case (name)
      "abort_phases": abort_phases();
      "crc_crowded": crc_crowded();
      "crc_edge": crc_edge();
      "late_first_trigger": late_first_trigger();
      "table_crc_words": table_crc_words();
      "table_axi_bursts": table_axi_bursts();
      "table_fields": table_fields();
      "fifo_backpressure": fifo_backpressure();
      "clamp_sat": clamp_sat();
      "all_excluded": all_excluded();
      "reset_all_ports": reset_all_ports();
      "watchdog_midline": watchdog_midline();
      "empty_rejected": empty_rejected();
      "abort_edges": abort_edges();
      "random_errors": random_errors();
      "axi_large": axi_large();
      "rejected_prefetch": rejected_prefetch();
      "rejected_chain": rejected_chain();
      "rejected_held": rejected_held();
      "retired_runs": retired_runs();
      default: super.run_extra(name, found);
    endcase
  endtask

  // Helpers
  function bit [31:0] table_addr(nbf_frame f, int j);
    return f.base + f.stride * 32'(j);
  endfunction

  function void reseal(ref bit [63:0] words[$]);
    words[words.size()-1] = {32'd0, env.model.crc32(words, words.size() - 1)};
  endfunction

  function void flip(bit [31:0] addr, int word, int bit_index);
    bit [31:0] key = (addr >> 3) + 32'(word);
    env.mem.mem[key] = env.mem.mem[key] ^ (64'd1 << bit_index);
  endfunction

  function void check_plan(string test, bit [15:0] expected[$]);
    foreach (expected[j]) begin
      if (env.lines[j].exp_flags != expected[j])
        nbf_log::error($sformatf(
                       "%s: line %0d planned flags 0x%04h, meant 0x%04h",
                       test,
                       j,
                       env.lines[j].exp_flags,
                       expected[j]
                       ));
    end
  endfunction

  // Lines that were only cut short still compute every output they keep
  function void check_cut_lines();
    foreach (env.lines[j])
    if (env.lines[j].valid && env.lines[j].exp_flags == 16'(1 << FlagAborted))
      env.lines[j].check_data = 1'b1;
  endfunction

  function longint index_cycle(int index);
    return env.adc.base + 2 * longint'(index);
  endfunction

  // No burst into a table's words after a given cycle, and its last word never arrives
  function void check_fetch_stopped(string test, bit [31:0] addr, int words, longint after);
    int late = 0;
    int issued = 0;
    foreach (env.mem.ar_at[a]) begin
      if (a >= addr && a < addr + 32'(8 * words)) begin
        issued++;
        if (env.mem.ar_at[a] > after) late++;
      end
    end
    if (issued == 0)
      nbf_log::error($sformatf("%s: table at 0x%08h was never requested", test, addr));
    if (late != 0)
      nbf_log::error($sformatf(
                     "%s: %0d bursts of the cancelled table at 0x%08h issued after cycle %0d",
                     test,
                     late,
                     addr,
                     after
                     ));
    if (env.mem.delivered_at.exists(addr + 32'(8 * (words - 1))))
      nbf_log::error($sformatf(
                     "%s: the cancelled table at 0x%08h was read to its last word", test, addr));
  endfunction

  // The held word arrives in the planned period, so the case is the one meant. Tables with a
  // held word are placed 2 KB apart, because the bursts issued before a header arrives read up
  // to 256 words and would otherwise hold the memory on the next table's word.
  function void check_held(string test, bit [31:0] addr, int index);
    longint at = env.mem.delivered_at.exists(addr) ? env.mem.delivered_at[addr] : -1;
    if (at < index_cycle(index) || at > index_cycle(index) + 1)
      nbf_log::error($sformatf(
                     "%s: held word 0x%08h arrived at cycle %0d, planned for index %0d (cycle %0d)",
                     test,
                     addr,
                     at,
                     index,
                     index_cycle(
                         index
                     )
                     ));
  endfunction

  // Early triggers in each phase of a running line
  task abort_phases();
    int len = 700;
    int segs[14] = '{8, 8, 8, 150, 8, 8, 8, 260, 8, 8, 8, 8, 8, 8};
    bit phase[14] = '{0, 1, 0, 1, 0, 1, 1, 0, 0, 1, 0, 1, 0, 0};
    int w[14];
    int discarded_word = 500;
    int hold;
    int fault_channel;
    int fault_at;
    bit [15:0] cut = 16'(1 << FlagAborted);
    bit [15:0] empty = 16'((1 << FlagAborted) | (1 << FlagEmpty));
    bit [15:0] expected[$];
    nbf_frame f;
    if (!require(16, 2)) return;
    f = new_frame(1, 1'b0, 0, 16, len);
    foreach (segs[k]) f.tables.push_back(random_table(f, segs[k]));

    // A spare table takes the fetch after the last line, so table 0 is read only once
    f.tables.push_back(random_table(f, 8));
    fault_channel = rng.range(0, 15);

    // Cut in the lag before the swap, after the swap, mid-output and in the last GAP periods
    w[0] = 40;
    w[1] = w[0] + 300;
    w[2] = w[1] + int'(Lag - Gap) + 7;
    w[3] = w[2] + 650;
    w[4] = w[3] + len;

    // Cut while table 5 is in its CRC check, then line 5 is emptied the next period
    hold = w[4] + int'(Lag - Gap) + 200;
    w[5] = hold;
    w[6] = w[5] + 1;

    // Table 7 is mid-fetch when line 7 is emptied, so its fetch is cancelled
    w[7] = w[6] + int'(Lag - Gap) + 200;
    w[8] = w[7] + 1;
    w[9] = w[8] + len + int'(Gap) + 100;
    fault_at = w[6] + int'(Lag - Gap) + 20;

    // A cut to exactly one output leaves the next table only 17 periods between the two swaps,
    // so line 11 cannot be valid. Line 12 is then cut to none.
    w[10] = w[9] + len + int'(Gap) + 100;
    w[11] = w[10] + int'(Gap) + 1;
    w[12] = w[11] + len + int'(Gap) + 100;
    w[13] = w[12] + int'(Gap);

    setup(f, w[13] + len + int'(Lag) + 700);
    env.stim.fill_noise(rng, 6000);

    // A fault between line 6's swap and the swap line 7 would have had is charged to line 8
    env.stim.set_valid(fault_channel, fault_at, fault_at + 2, ValidMissing);
    env.mem.hold_index[table_addr(f, 5)+32'(8*(f.tables[5].word_count()-1))] = hold;

    // Line 0 is cut while its own table is in its CRC check
    env.mem.hold_index[table_addr(f, 0)+32'(8*(f.tables[0].word_count()-1))] = w[1];

    // An error response on a beat that arrives after the cancel must be dropped with it
    env.mem.resp_map[table_addr(f, 7)+32'(8*discarded_word)] = 2'b10;
    foreach (w[k]) void'(env.plan_trigger(w[k], phase[k]));
    env.lines[11].table_not_ready = 1'b1;
    env.evaluate();
    expected = '{
        cut,
        cut,
        cut,
        cut,
        cut,
        empty,
        16'(cut | (1 << FlagChannelFault)),
        empty,
        0,
        0,
        cut,
        16'(1 << FlagNotReady),
        empty,
        0
    };
    check_plan("abort_phases", expected);
    if (env.lines[8].excluded != 64'(1) << fault_channel || env.lines[9].excluded != 0)
      nbf_log::error("abort_phases: planned exclusions of lines 8 and 9");
    if (env.lines[0].len_eff != 284 || env.lines[1].len_eff != 479
        || env.lines[3].len_eff != len - int'(Gap) || env.lines[10].len_eff != 1)
      nbf_log::error("abort_phases: planned cut lengths");
    check_cut_lines();
    env.run(1'b0);

    if (!env.model_only) begin
      longint request;
      check_held("abort_phases", table_addr(f, 5) + 32'(8 * (f.tables[5].word_count() - 1)), hold);
      check_held("abort_phases", table_addr(f, 0) + 32'(8 * (f.tables[0].word_count() - 1)), w[1]);
      check_fetch_stopped("abort_phases", table_addr(f, 7), f.tables[7].word_count(), index_cycle(
                          w[8]) + 16);
      if (!env.mem.delivered_at.exists(
              table_addr(f, 7) + 32'(8 * discarded_word)
          ) || env.mem.delivered_at[table_addr(
              f, 7
          )+32'(8*discarded_word)] < index_cycle(
              w[8]
          ))
        nbf_log::error("abort_phases: the error beat of table 7 did not arrive after the cancel");
      request = env.mem.ar_at.exists(table_addr(f, 8)) ? env.mem.ar_at[table_addr(f, 8)] : -1;
      if (request < index_cycle(
              w[8]
          ) || request > index_cycle(
              w[8]
          ) + 2 * longint'(env.mem.latency) + 16)
        nbf_log::error($sformatf(
                       "abort_phases: table 8 requested at cycle %0d, line 7 emptied at cycle %0d",
                       request,
                       index_cycle(
                           w[8]
                       )
                       ));
    end
    env.finish();
  endtask

  // Triggers in consecutive periods during a CRC check, and a next table too large to arrive
  task crc_crowded();
    int len = 1500;
    int segs[4] = '{8, 260, 400, 8};
    int w[4];
    int hold;
    bit [15:0] expected[$];
    nbf_frame f;
    if (!require(16, 2)) return;
    f = new_frame(1, 1'b0, 0, 16, len);
    foreach (segs[k]) f.tables.push_back(random_table(f, segs[k]));

    // Table 2 starts at the emptying of line 1 and needs more than LAG - GAP periods
    w[0] = 40;
    hold = w[0] + int'(Lag - Gap) + 760;
    w[1] = hold;
    w[2] = hold + 1;
    w[3] = w[2] + 600;
    if (f.tables[2].word_count() <= 2 * int'(Lag - Gap))
      nbf_log::error("crc_crowded: table 2 could arrive before its swap");
    setup(f, w[3] + len + int'(Lag) + 700);
    env.stim.fill_noise(rng, 6000);
    env.mem.hold_index[table_addr(f, 1)+32'(8*(f.tables[1].word_count()-1))] = hold;
    void'(env.plan_trigger(w[0]));
    void'(env.plan_trigger(w[1], 1'b0));
    void'(env.plan_trigger(w[2], 1'b1));
    void'(env.plan_trigger(w[3]));
    env.lines[2].table_not_ready = 1'b1;
    env.evaluate();
    expected = '{
        16'(1 << FlagAborted),
        16'((1 << FlagAborted) | (1 << FlagEmpty)),
        16'(1 << FlagNotReady),
        16'd0
    };
    check_plan("crc_crowded", expected);
    check_cut_lines();
    env.run(1'b0);
    if (!env.model_only) begin
      check_held("crc_crowded", table_addr(f, 1) + 32'(8 * (f.tables[1].word_count() - 1)), hold);
      check_fetch_stopped("crc_crowded", table_addr(f, 2), f.tables[2].word_count(), index_cycle(
                          w[2] + int'(Lag - Gap)) + 16);
    end
    env.finish();
  endtask

  // The last word of each table held to a few periods around its swap
  task crc_edge();
    int len = 128;
    int spacing = 500;
    int none = 99;
    int middle = -50;
    int lead[10] = '{2, 3, 1, 99, 0, 99, -1, 99, -50, 99};
    bit [15:0] expected[$];
    nbf_frame f;
    if (!require(16, 2)) return;
    f = new_frame(1, 1'b0, 0, 16, len);
    foreach (lead[k]) f.tables.push_back(random_table(f, lead[k] == middle ? 40 : 8));
    f.stride = 32'h800;

    // One spare table, so that the fetch after the last line does not read table 0 again
    f.tables.push_back(random_table(f, 8));
    setup(f, 40 + 10 * spacing + 1200);
    env.stim.fill_noise(rng, 6000);
    foreach (lead[k]) begin
      int w0 = 40 + k * spacing;
      int swap = w0 + int'(Lag - Gap);
      bit [31:0] base = table_addr(f, k);
      nbf_line ln = env.plan_trigger(w0, k % 2 == 1);
      if (lead[k] == middle) begin
        // A word in the middle held past the swap leaves bursts outstanding at the cancel
        env.mem.hold_index[base+32'(8*100)] = swap + 4;
        ln.table_not_ready = 1'b1;
      end else if (lead[k] != none) begin
        env.mem.hold_index[base+32'(8*(f.tables[k].word_count()-1))] = swap - lead[k];
        ln.table_not_ready = lead[k] <= 2;
      end
      expected.push_back(ln.table_not_ready ? 16'(1 << FlagNotReady) : 16'd0);
    end
    env.evaluate();
    check_plan("crc_edge", expected);
    env.run(1'b0);
    if (!env.model_only) begin
      foreach (lead[k]) begin
        bit [31:0] base = table_addr(f, k);
        int swap = 40 + k * spacing + int'(Lag - Gap);
        if (lead[k] == middle) check_held("crc_edge", base + 32'(8 * 100), swap + 4);
        else if (lead[k] != none)
          check_held("crc_edge", base + 32'(8 * (f.tables[k].word_count() - 1)), swap - lead[k]);
      end
    end
    env.finish();
  endtask

  // Three tables of a frame committed long before its first trigger
  task late_first_trigger();
    int len = 400;
    int w[3];
    nbf_frame f;
    if (!require(16, 2)) return;
    f = new_frame(1, 1'b0, 0, 16, len);
    for (int k = 0; k < 3; k++) f.tables.push_back(random_table(f, 24));
    w[0] = 6000;
    w[1] = w[0] + len + int'(Gap) + 40;
    w[2] = w[1] + len + int'(Gap) + 300;
    setup(f, w[2] + len + int'(Lag) + 700);
    env.stim.fill_noise(rng, 6000);
    foreach (w[k]) void'(env.plan_trigger(w[k], k == 1));
    env.evaluate();
    env.expect_clean();
    env.run(1'b0);
    if (!env.model_only) check_second_fetch(f, w[0]);
    env.finish();
  endtask

  // The table after table 0 may only be requested at line 0's swap
  function void check_second_fetch(nbf_frame f, int w0);
    longint request = env.mem.ar_at.exists(table_addr(f, 1)) ? env.mem.ar_at[table_addr(f, 1)] : -1;
    if (request < index_cycle(w0 + int'(Lag - Gap)) - 4)
      nbf_log::error($sformatf(
                     "late_first_trigger: table 1 requested at cycle %0d, line 0 swaps at cycle %0d",
                     request,
                     index_cycle(
                         w0 + int'(Lag - Gap)
                     )
                     ));
  endfunction

  // One flipped bit in each part of a table, each followed by a clean table
  task table_crc_words();
    int len = 100;
    int spacing = 300;
    int per_beam;
    int word[$];
    int bit_index[$];
    string where[$];
    bit [15:0] expected[$];
    nbf_frame f;
    if (!require(16, 2)) return;
    f = new_frame(1, 1'b0, 0, 16, len);

    // Words of a two-beam table of 12 segments, 43 per stored beam
    per_beam = 16 + 3 + 24;
    word = '{
        0,
        0,
        1,
        1 + per_beam + 15,
        1 + 16,
        per_beam + 19,
        1 + 19,
        1 + 20,
        2 * per_beam,
        2 * per_beam + 1,
        2 * per_beam + 1
    };
    bit_index = '{19, 60, 25, 50, 14, 63, -1, 7, 40, 0, 47};
    where = '{
        "header bit 19",
        "header bit 60",
        "weight of beam 0 channel 0",
        "reserved bits of beam 1 channel 15",
        "unused bits of a boundary",
        "last boundary word of beam 1",
        "a stored code of beam 0",
        "an unused code word",
        "last code word of beam 1",
        "CRC bit 0",
        "CRC bit 47"
    };
    foreach (word[k]) begin
      f.tables.push_back(random_table(f, 12));
      f.tables.push_back(random_table(f, 12));
    end
    f.tables.push_back(random_table(f, 12));
    setup(f, 40 + f.tables.size() * spacing + 1200);
    env.stim.fill_noise(rng, 6000);
    foreach (word[k]) begin
      bit [31:0] base = table_addr(f, 2 * k);
      int b = bit_index[k];

      // A stored code is changed from 0 to 1 or from 1 to 0, never to 3
      if (b < 0) begin
        bit [63:0] w = env.mem.mem[(base>>3)+32'(word[k])];
        b = 0;
        for (int i = 15; i >= 0; i--) if (!w[2*i+1]) b = 2 * i;
      end
      flip(base, word[k], b);
      if (f.tables[2*k].word_count() != 2 * per_beam + 2)
        nbf_log::error("table_crc_words: table size");
    end
    for (int j = 0; j < f.tables.size(); j++) begin
      void'(env.plan_trigger(40 + j * spacing, j % 3 == 1));
      expected.push_back(j % 2 == 0 && j < 2 * word.size() ? 16'(1 << FlagTableCrc) : 16'd0);
    end
    env.evaluate();
    check_plan("table_crc_words", expected);
    foreach (word[k])
      if (env.lines[2*k].exp_flags != 16'(1 << FlagTableCrc))
        nbf_log::error($sformatf("table_crc_words: %s is not a CRC error", where[k]));
    env.run();
    env.finish();
  endtask

  // Error responses on the first, last and middle beats of each burst, and past the last word
  task table_axi_bursts();
    int len = 300;
    int spacing = 450;
    int at[8] = '{0, 63, 64, 150, 192, 213, 214, 255};
    int unaligned_at[2] = '{1, 2};
    bit [15:0] axi = 16'(1 << FlagTableAxi);
    bit [15:0] expected[$];
    int w0 = 40;
    int commit_at;
    nbf_frame f;
    nbf_frame g;
    if (!require(16, 2)) return;

    // Aligned tables are read as words 0-63, 64-127, 128-191 and 192-255 before the header is known
    f = new_frame(1, 1'b0, 0, 16, len);
    f.base = f.base & ~32'h1FF;
    f.stride = 32'h800;
    foreach (at[k]) begin
      f.tables.push_back(random_table(f, 40));
      if (k < 6) f.tables.push_back(random_table(f, 40));
    end
    f.tables.push_back(random_table(f, 40));

    // A base two words below a 512-byte boundary gives a first burst of two beats
    g = new_frame(1, 1'b0, 0, 16, len);
    g.base = (g.base & ~32'h1FF) + 32'h1F0;
    g.stride = 32'h800;
    for (int k = 0; k < 5; k++) g.tables.push_back(random_table(g, 40));
    setup(f, 40 + 22 * spacing + 1500);
    env.place_frame(g);
    env.stim.fill_noise(rng, 6000);
    if (f.tables[0].word_count() != 214) nbf_log::error("table_axi_bursts: table size");

    // Bad and clean tables alternate, and words past the last one are never requested
    begin
      int j = 0;
      foreach (at[k]) begin
        env.mem.resp_map[table_addr(f, j)+32'(8*at[k])] = k % 2 == 0 ? 2'b10 : 2'b11;
        expected.push_back(at[k] < 214 ? axi : 16'd0);
        j++;
        if (k < 6) begin
          expected.push_back(16'd0);
          j++;
        end
      end
      expected.push_back(16'd0);
    end
    foreach (expected[j]) begin
      void'(env.plan_trigger(w0, j % 2 == 1));
      w0 += spacing;
    end

    // Second frame
    commit_at = w0 - spacing + int'(Lag - Gap) + 10;
    env.plan_frame_commit(commit_at, g);
    w0 = commit_at + 60;
    foreach (unaligned_at[k]) begin
      env.mem.resp_map[table_addr(g, 2*k)+32'(8*unaligned_at[k])] = k == 0 ? 2'b11 : 2'b10;
      expected.push_back(axi);
      expected.push_back(16'd0);
    end
    expected.push_back(16'd0);
    for (int k = 0; k < 5; k++) begin
      void'(env.plan_trigger(w0, k % 2 == 0));
      w0 += spacing;
    end
    env.evaluate();
    check_plan("table_axi_bursts", expected);
    env.run(1'b0);

    // A fetch never requests a word past the table's last one, so the error
    // responses planted there must stay unread
    if (!env.model_only) begin
      foreach (at[k]) begin
        if (at[k] >= 214) begin
          int j = 2 * 6 + (k - 6);
          if (env.mem.delivered_at.exists(table_addr(f, j) + 32'(8 * at[k])))
            nbf_log::error($sformatf(
                           "table_axi_bursts: word %0d past the end of table %0d was read",
                           at[k],
                           j
                           ));
        end
      end
      if (!env.mem.ar_at.exists(g.base) || !env.mem.ar_at.exists(g.base + 32'h10))
        nbf_log::error("table_axi_bursts: the unaligned table did not start with a short burst");
    end
    env.finish();
  endtask

  // Error responses deep in tables of 512 segments, fetched while the previous line runs
  task axi_large();
    int len = 1200;
    int spacing = 1500;
    int at[2];
    bit [15:0] expected[$];
    nbf_frame f;
    if (!require(16, 2)) return;
    f = new_frame(1, 1'b0, 0, 16, len);
    for (int k = 0; k < 5; k++) f.tables.push_back(random_table(f, 512, 1500, 6000, 40));
    setup(f, first_trigger(f.tables[0]) + 5 * spacing + 1500);
    env.stim.fill_noise(rng, 6000);

    // The CRC word in the last burst, then a beat in a middle burst
    at[0] = f.tables[0].word_count() - 1;
    at[1] = f.tables[2].word_count() / 2 + 3;
    env.mem.resp_map[table_addr(f, 0)+32'(8*at[0])] = 2'b11;
    env.mem.resp_map[table_addr(f, 2)+32'(8*at[1])] = 2'b10;
    for (int k = 0; k < 4; k++) begin
      void'(env.plan_trigger(first_trigger(f.tables[0]) + k * spacing, k == 1));
      expected.push_back(k % 2 == 0 ? 16'(1 << FlagTableAxi) : 16'd0);
    end
    env.evaluate();
    check_plan("axi_large", expected);
    if (f.tables[0].word_count() != 2 + 2 * (16 + 128 + 1024))
      nbf_log::error("axi_large: table size");
    env.run();
    env.finish();
  endtask

  // Header and field checks of the parser at their limits
  typedef enum {
    FieldSegs,
    FieldWordsMore,
    FieldWordsLess,
    FieldBeamsLess,
    FieldBeamsMore,
    FieldHalf,
    FieldFirst,
    FieldWidth,
    FieldTag,
    FieldTauOver,
    FieldTauTop,
    FieldUnit0,
    FieldUnit5,
    FieldUnit7,
    FieldBoundZero,
    FieldBoundEqual,
    FieldBoundDown,
    FieldCode3,
    FieldTagAxi,
    FieldCrcAxi,
    GoodTauMax,
    GoodTauZero,
    GoodCode3Unused,
    GoodBoundTop,
    GoodStartTop,
    GoodPlain
  } field_case_e;

  // Changes to the table spec, before encoding
  function void spoil_spec(nbf_table_spec t, field_case_e c);
    int last = t.segs - 1;
    case (c)
      FieldTauOver: t.tau0[1][15] = TauMax + 1;
      FieldTauTop: t.tau0[0][3] = 8191;
      FieldUnit0: t.unit[0][0] = 0;
      FieldUnit5: t.unit[1][8] = 5;
      FieldUnit7: t.unit[1][15] = 7;
      FieldBoundZero: t.bnd[1][0] = 0;
      FieldBoundEqual: t.bnd[1][5] = t.bnd[1][4];
      FieldBoundDown: t.bnd[1][last] = t.bnd[1][last-1] - 1;
      FieldCode3: t.code[1][last][15] = 2'd3;
      GoodTauMax, GoodTauZero: begin
        int i = c == GoodTauMax ? 6 : 9;
        t.tau0[0][i] = c == GoodTauMax ? TauMax : 0;
        t.dir[0][i]  = c == GoodTauZero;
        for (int s = 0; s < t.segs; s++) t.code[0][s][i] = 2'd0;
      end
      GoodBoundTop: t.bnd[0][last] = 16383;
      GoodStartTop: t.start[1][2] = 16383;
      default: ;
    endcase
  endfunction

  // Changes to the encoded words, resealed with a fresh CRC
  function void spoil_words(ref bit [63:0] words[$], input field_case_e c);
    bit [63:0] h = words[0];
    case (c)
      FieldSegs: begin
        h[42:33] = 10'd513;
        h[55:43] = 13'(2 + 2 * (16 + 129 + 2 * 513));
      end
      FieldWordsMore: h[55:43] = h[55:43] + 13'd1;
      FieldWordsLess: h[55:43] = h[55:43] - 13'd1;
      FieldBeamsLess: h[17:16] = 2'd0;
      FieldBeamsMore: h[17:16] = 2'd2;
      FieldHalf: h[18] = 1'b1;
      FieldFirst: h[25:20] = 6'd2;
      FieldWidth: h[32:26] = 7'd14;
      FieldTag, FieldTagAxi: h[15:0] = 16'h4247;
      GoodCode3Unused: begin
        // Code fields of channels 16 and up are not stored at this width
        int code_word = 1 + 16 + 3;
        words[code_word][33:32]   = 2'd3;
        words[code_word+1][63:62] = 2'd3;
      end
      default: ;
    endcase
    words[0] = h;
    reseal(words);
    if (c == FieldCrcAxi) words[words.size()-1] ^= 64'h1;
  endfunction

  task table_fields();
    int len = 120;
    int spacing = 260;
    field_case_e cases[$];
    bit [15:0] expected[$];
    bit [15:0] format = 16'(1 << FlagTableFormat);
    nbf_frame f;
    if (!require(16, 2)) return;
    f = new_frame(1, 1'b0, 0, 16, len);

    // Each rejected table is followed by a clean one
    for (int c = FieldSegs; c <= FieldCode3; c++) begin
      cases.push_back(field_case_e'(c));
      cases.push_back(GoodPlain);
    end
    for (int c = GoodTauMax; c <= GoodStartTop; c++) cases.push_back(field_case_e'(c));
    foreach (cases[k]) begin
      nbf_table_spec t = random_table(f, 12);
      spoil_spec(t, cases[k]);
      f.tables.push_back(t);
      case (cases[k])
        FieldTagAxi: expected.push_back(16'(format | (1 << FlagTableAxi)));
        FieldCrcAxi: expected.push_back(16'((1 << FlagTableCrc) | (1 << FlagTableAxi)));
        default: expected.push_back(cases[k] < GoodTauMax ? format : 16'd0);
      endcase
    end
    setup(f, 40 + cases.size() * spacing + 1200);
    foreach (cases[k]) begin
      bit [63:0] words[$];
      env.model.encode(f.tables[k], words);
      spoil_words(words, cases[k]);
      env.mem.load(table_addr(f, k), words);
      if (cases[k] == FieldTagAxi) env.mem.resp_map[table_addr(f, k)] = 2'b10;
      if (cases[k] == FieldCrcAxi)
        env.mem.resp_map[table_addr(f, k)+32'(8*(words.size()-1))] = 2'b11;
    end
    env.stim.fill_noise(rng, 6000);
    foreach (cases[k]) void'(env.plan_trigger(40 + k * spacing, k % 2 == 1));
    env.evaluate();
    check_plan("table_fields", expected);
    foreach (cases[k])
      if (env.lines[k].exp_flags != expected[k])
        nbf_log::error($sformatf("table_fields: case %s planned wrong", cases[k].name()));
    env.run();
    env.finish();
  endtask

  // Stalls just inside and just past the output FIFO, and one across the next line's samples
  task fifo_backpressure();
    int len = 400;
    int w[5];
    int from[3];
    int to[3];
    int stall_index = 100;
    int early[3];
    bit [15:0] truncated = 16'(1 << FlagTruncated);
    bit [15:0] expected[$];
    nbf_frame f;
    if (!require(16, 2)) return;
    f = new_frame(1, 1'b0, 0, 16, len);
    for (int k = 0; k < 5; k++) f.tables.push_back(random_table(f, 12));
    foreach (w[k]) w[k] = 40 + k * 700;

    // 28 periods fit the 32-beat FIFO, 40 do not, and the third stall ends 200 periods before
    // line 3's first output
    from[0] = w[0] + int'(Lag) + stall_index;
    to[0]   = from[0] + 27;
    from[1] = w[1] + int'(Lag) + stall_index;
    to[1]   = from[1] + 39;
    from[2] = w[2] + int'(Lag) + stall_index;
    to[2]   = w[3] + 300;
    setup(f, w[4] + len + int'(Lag) + 700);
    env.stim.fill_noise(rng, 6000);
    foreach (w[k]) void'(env.plan_trigger(w[k], k == 3));
    env.evaluate();
    expected = '{16'd0, truncated, truncated, 16'd0, 16'd0};
    foreach (expected[j]) begin
      env.lines[j].exp_flags |= expected[j];
      env.lines[j].check_data = 1'b1;
    end
    check_plan("fifo_backpressure", expected);
    fork
      begin
        foreach (from[k]) begin
          env.sink.stall_first = from[k];
          env.sink.stall_last  = to[k];
          env.adc.wait_index(from[k]);
          early[k] = env.lines[k].beats_seen;
          env.adc.wait_index(to[k] + 1);
        end
      end
    join_none
    env.run(1'b0);

    // A full FIFO is delivered after the stall, give or take the beat in the output register
    if (!env.model_only) begin
      for (int j = 1; j <= 2; j++) begin
        int after = env.lines[j].beats_seen - early[j];
        nbf_log::info($sformatf(
                      "fifo_backpressure: line %0d delivered %0d beats before its stall and %0d after",
                      j,
                      early[j],
                      after
                      ));
        if (after < 31 || after > 33)
          nbf_log::error(
              $sformatf(
              "fifo_backpressure: line %0d delivered %0d beats after its stall began", j, after));
      end
    end
    env.finish();
  endtask

  // Delays that reach both ends of the range, step past them, and a saturating interpolator
  function nbf_table_spec ramp_table(nbf_frame f, int overshoot_low, int overshoot_high);
    nbf_table_spec t = new(1, 1'b0, 0, 16, 16);
    for (int b = 0; b < 2; b++) begin
      for (int s = 0; s < 16; s++) t.bnd[b][s] = 10 * (s + 1) + b;
      for (int i = 0; i < 16; i++) begin
        int u = 1 + i % 4;
        int code = 1 + i % 2;
        int steps = 12 / code;
        t.unit[b][i] = u;
        t.dir[b][i] = b == 0;
        t.weight[b][i] = 2048;
        t.tau0[b][i] = b == 0 ? 12 * u : TauMax - 12 * u;
        for (int s = 0; s < steps; s++) t.code[b][s][i] = 2'(code);
      end
    end
    if (overshoot_low >= 0) t.code[0][12][overshoot_low] = 2'd1;
    if (overshoot_high >= 0) t.code[1][13][overshoot_high] = 2'd2;
    return t;
  endfunction

  function void write_bank_plan(int index);
    for (int k = 0; k < 64; k++)
    env.plan_write(index, 12'(RegCoefBase + 4 * k), {18'd0, 14'(env.coef[k])});
    env.plan_write(index, RegCtrl, 32'h9);
  endfunction

  task clamp_sat();
    int len = 300;
    int spacing = 600;
    int identity[64];
    bit [15:0] clamped = 16'(1 << FlagDelayClamped);
    bit [15:0] expected[$];
    nbf_frame f;
    if (!require(16, 2)) return;
    f = new_frame(1, 1'b0, 0, 16, len);
    f.tables.push_back(ramp_table(f, -1, -1));
    f.tables.push_back(ramp_table(f, 3, -1));
    f.tables.push_back(ramp_table(f, -1, 9));
    f.tables.push_back(ramp_table(f, -1, -1));
    f.tables.push_back(ramp_table(f, -1, -1));
    identity = env.coef;
    setup(f, 40 + 5 * spacing + 1200);
    env.stim.fill_noise(rng, 6000);
    for (int k = 0; k < 3; k++) void'(env.plan_trigger(40 + k * spacing, k == 1));

    // Taps 1 and 2 at nearly 2 each give up to four times a sample, past the interpolator range
    for (int p = 0; p < 16; p++) begin
      env.coef[4*p+0] = 0;
      env.coef[4*p+1] = 8191;
      env.coef[4*p+2] = 8191;
      env.coef[4*p+3] = 0;
    end
    write_bank_plan(40 + 2 * spacing + int'(Lag - Gap) + 10);
    void'(env.plan_trigger(40 + 3 * spacing));
    env.coef = identity;
    write_bank_plan(40 + 3 * spacing + int'(Lag - Gap) + 10);
    void'(env.plan_trigger(40 + 4 * spacing, 1'b1));
    env.evaluate();
    expected = '{16'd0, clamped, clamped, 16'(1 << FlagOutputSat), 16'd0};
    check_plan("clamp_sat", expected);
    foreach (env.lines[j]) env.lines[j].check_data = 1'b1;

    // Only the interpolator saturates, the beam sums stay inside 16 bits
    foreach (env.lines[3].exp_data[n]) begin
      for (int b = 0; b < 2; b++) begin
        int v = int'(shortint'(env.lines[3].exp_data[n][16*b+:16]));
        if (v == 32767 || v == -32768) nbf_log::error("clamp_sat: planned beam saturation");
      end
    end
    env.run();
    env.finish();
  endtask

  // All 64 channels excluded by their own faults, then a partial exclusion and a long clip
  task all_excluded();
    int len = 300;
    int w[5];
    int partial[$];
    bit [15:0] expected[$];
    bit [63:0] partial_mask = '0;
    nbf_frame f;
    nbf_table_spec late_start;
    if (!require(64, 4)) return;
    f = new_frame(2, 1'b0, 0, 64, len);
    for (int k = 0; k < 5; k++) f.tables.push_back(random_table(f, 16));

    // Every channel of line 1 starts late, so its first beats have no active channel
    late_start = f.tables[1];
    for (int b = 0; b < 4; b++)
      for (int i = 0; i < 64; i++) late_start.start[b][i] = 20 + rng.range(0, 40);
    env.stuck_run = 32;
    w[0] = 40;
    w[1] = 900;
    w[2] = 1800;
    w[3] = 2700;
    w[4] = 3700;
    setup(f, w[4] + len + int'(Lag) + 700);
    env.stim.fill_noise(rng, 6000);

    // Half the channels misaligned and half stuck between the windows of lines 0 and 1
    for (int c = 0; c < 32; c++) env.stim.set_valid(c, 860, 865, ValidMissing);
    for (int c = 32; c < 64; c++) env.stim.set_stuck(c, 850, 890, 100 + c);

    // Twenty channels faulted between lines 1 and 2
    while (partial.size() < 20) begin
      int c = rng.range(0, 63);
      if (!partial_mask[c]) begin
        partial_mask[c] = 1'b1;
        partial.push_back(c);
      end
    end
    foreach (partial[k]) begin
      if (k % 2 == 0) env.stim.set_valid(partial[k], 1720, 1721, ValidOffPhase);
      else env.stim.set_stuck(partial[k], 1710, 1760, -3000 + k);
    end

    // A full-scale clip five times the stuck run, between lines 3 and 4
    env.stim.set_stuck(5, 3510, 3660, 8191);
    foreach (w[k]) void'(env.plan_trigger(w[k], k % 2 == 1));
    env.evaluate();
    expected = '{16'd0, 16'(1 << FlagNoChannels), 16'd0, 16'd0, 16'd0};
    check_plan("all_excluded", expected);
    if (env.lines[1].excluded != '1 || env.lines[2].excluded != partial_mask
        || env.lines[3].excluded != 0 || env.lines[4].excluded != 0)
      nbf_log::error("all_excluded: planned exclusions");
    env.lines[1].check_data = 1'b1;
    begin
      int quiet = 0;
      int flagged = 0;
      foreach (env.lines[1].exp_data[n]) begin
        if (env.lines[1].exp_data[n] != 0) nbf_log::error("all_excluded: nonzero planned beat");
        if (env.lines[1].exp_user[n][2]) flagged++;
        else quiet++;
      end
      if (quiet == 0 || flagged == 0)
        nbf_log::error($sformatf(
                       "all_excluded: %0d quiet and %0d flagged beats planned", quiet, flagged));
    end
    env.run();
    env.finish();
  endtask

  // Random early triggers and damaged tables
  // A cut to 17 to 40 periods leaves the next table too little time, so that line is planned
  // TABLE_NOT_READY with a good table. That only holds when the cut line's own table is good,
  // because a rejected table starts the next fetch at once.
  task random_errors();
    int len = 300;
    int count = 60;
    int spacing[$];
    bit bad[$];
    bit short_next[$];
    int w0 = 40;
    nbf_frame f;
    if (!require(16, 2)) return;
    f = new_frame(1, 1'b0, 0, 16, len);
    env.sink.mode = ReadyRandom;
    env.sink.ready_percent = 80;

    // Spacing to the next trigger, and which tables are damaged
    for (int k = 0; k < count; k++) begin
      bit after_short = k > 0 && short_next[k-1];
      int kind = rng.range(0, 9);
      bad.push_back(!after_short && rng.chance(40));
      short_next.push_back(1'b0);
      if (after_short) spacing.push_back(rng.range(250, 500));
      else if (kind < 3) spacing.push_back(rng.range(1, 15));
      else if (kind < 5 && !bad[k]) begin
        spacing.push_back(rng.range(17, 40));
        short_next[k] = 1'b1;
      end else if (kind < 8) spacing.push_back(rng.range(150, 315));
      else spacing.push_back(rng.range(316, 500));
    end
    for (int k = 0; k <= count; k++) f.tables.push_back(random_table(f, rng.range(0, 10)));
    f.stride = 32'h800;
    setup(f, 40 + 520 * count + 1500);
    env.stim.fill_noise(rng, 6000);

    // One fault per damaged table: a flipped bit, an error response or a bad field
    for (int k = 0; k < count; k++) begin
      bit [31:0] base = table_addr(f, k);
      int words = f.tables[k].word_count();
      if (!bad[k]) continue;
      case (rng.range(
          0, 3
      ))
        0: flip(base, words - 1, rng.range(0, 63));
        1: flip(base, rng.range(1, 16), rng.range(20, 31));
        2: env.mem.resp_map[base+32'(8*rng.range(0, words+40))] = rng.chance(50) ? 2'b10 : 2'b11;
        default: begin
          bit [63:0] words_seen[$];
          env.model.encode(f.tables[k], words_seen);
          words_seen[rng.range(1, 16)][18:16] = rng.chance(50) ? 3'd0 : 3'd5;
          reseal(words_seen);
          env.mem.load(base, words_seen);
        end
      endcase
    end

    // Triggers one period apart keep the phase from falling, so the pulses stay apart
    begin
      bit phase = 1'b0;
      for (int k = 0; k < count; k++) begin
        nbf_line ln = env.plan_trigger(w0, phase);
        if (k > 0 && short_next[k-1]) ln.table_not_ready = 1'b1;
        phase = spacing[k] == 1 ? phase | rng.range(0, 1) : rng.range(0, 1);
        w0 += spacing[k];
      end
    end
    env.evaluate();
    check_cut_lines();
    begin
      int empty = 0;
      int cut = 0;
      int invalid = 0;
      int clean = 0;
      foreach (env.lines[j]) begin
        if (env.lines[j].exp_flags[FlagEmpty]) empty++;
        else if (!env.lines[j].valid) invalid++;
        else if (env.lines[j].exp_flags[FlagAborted]) cut++;
        else clean++;
      end
      nbf_log::info($sformatf(
                    "random_errors: %0d empty, %0d invalid, %0d cut and %0d clean lines planned",
                    empty,
                    invalid,
                    cut,
                    clean
                    ));
      if (empty == 0 || invalid == 0 || cut == 0 || clean == 0)
        nbf_log::error("random_errors: the plan misses a kind of line");
    end
    env.run();
    env.finish();
  endtask

  // Cuts in the period of the swap, around the first output and at the end of the trigger window
  task abort_edges();
    int len = 600;
    int step[8] = '{488, 504, 503, 489, 600, 616, 615, 700};
    int w0 = 40;
    int hold;
    bit [15:0] cut = 16'(1 << FlagAborted);
    bit [15:0] expected[$];
    nbf_frame f;
    if (!require(16, 2)) return;
    f = new_frame(1, 1'b0, 0, 16, len);
    for (int k = 0; k < 12; k++) f.tables.push_back(random_table(f, 8));
    f.stride = 32'h800;
    setup(f, 40 + 12 * 700 + 1500);
    env.stim.fill_noise(rng, 6000);
    void'(env.plan_trigger(w0));
    foreach (step[k]) begin
      w0 += step[k];
      void'(env.plan_trigger(w0, k % 2 == 1));
    end

    // Table 9 fails its CRC in the period in which its line is emptied
    hold = w0 + int'(Lag - Gap) + 150;
    flip(table_addr(f, 9), f.tables[9].word_count() - 1, 9);
    env.mem.hold_index[table_addr(f, 9)+32'(8*(f.tables[9].word_count()-1))] = hold;
    void'(env.plan_trigger(hold - 10));
    void'(env.plan_trigger(hold));
    void'(env.plan_trigger(hold + len + int'(Gap) + 100));
    env.evaluate();
    expected = '{cut, cut, cut, cut, cut, 0, cut, 0, 0, 16'(cut | (1 << FlagEmpty)), 0, 0};
    check_plan("abort_edges", expected);
    if (env.lines[0].len_eff != 472 || env.lines[1].len_eff != 488 || env.lines[5].len_eff != len
        || env.lines[6].len_eff != len - 1)
      nbf_log::error("abort_edges: planned lengths");
    check_cut_lines();
    env.run(1'b0);
    if (!env.model_only)
      check_held("abort_edges", table_addr(f, 9) + 32'(8 * (f.tables[9].word_count() - 1)), hold);
    env.finish();
  endtask

  // A table rejected before its line is triggered starts the next fetch at once
  task rejected_prefetch();
    int len = 300;
    int w[4] = '{40, 1000, 1200, 1800};
    longint rejected_at;
    longint request;
    bit [15:0] expected[$];
    nbf_frame f;
    if (!require(16, 2)) return;
    f = new_frame(1, 1'b0, 0, 16, len);
    for (int k = 0; k < 5; k++) f.tables.push_back(random_table(f, k == 2 ? 400 : 8));
    setup(f, w[3] + len + int'(Lag) + 700);
    env.stim.fill_noise(rng, 6000);

    // Table 1 fails on its header soon after line 0's swap, long before line 1's trigger.
    // Table 2 has 1,834 words and needs about 950 periods, so line 2 is valid only if its
    // fetch starts well before line 1's trigger.
    env.mem.resp_map[table_addr(f, 1)] = 2'b11;
    foreach (w[k]) void'(env.plan_trigger(w[k]));
    env.evaluate();
    expected = '{0, 16'(1 << FlagTableAxi), 0, 0};
    check_plan("rejected_prefetch", expected);
    env.run(1'b0);
    if (!env.model_only) begin
      rejected_at = env.mem.delivered_at.exists(table_addr(f, 1)) ?
          env.mem.delivered_at[table_addr(f, 1)] : -1;
      request = env.mem.ar_at.exists(table_addr(f, 2)) ? env.mem.ar_at[table_addr(f, 2)] : -1;
      nbf_log::info($sformatf(
                    "rejected_prefetch: table 1 rejected at index %0d, table 2 requested at index %0d, line 1 triggered at %0d",
                    (rejected_at - env.adc.base) / 2,
                    (request - env.adc.base) / 2,
                    w[1]
                    ));
      if (rejected_at < 0 || request < rejected_at
          || request > rejected_at + 2 * longint'(env.mem.latency) + 16)
        nbf_log::error($sformatf(
                       "rejected_prefetch: table 2 requested at cycle %0d, table 1 rejected at cycle %0d",
                       request,
                       rejected_at
                       ));
    end
    env.finish();
  endtask

  // Four rejected tables ahead of the triggers fill the descriptors, and the fifth fetch waits
  task rejected_chain();
    int len = 300;
    int w[6] = '{40, 1500, 1900, 2300, 2700, 3100};
    longint rejected_at[5];
    longint request[6];
    bit [15:0] axi = 16'(1 << FlagTableAxi);
    bit [15:0] expected[$];
    nbf_frame f;
    if (!require(16, 2)) return;
    f = new_frame(1, 1'b0, 0, 16, len);
    for (int k = 0; k < 7; k++) f.tables.push_back(random_table(f, 40));
    setup(f, w[5] + len + int'(Lag) + 700);
    env.stim.fill_noise(rng, 8000);

    for (int k = 1; k <= 4; k++) env.mem.resp_map[table_addr(f, k)] = k % 2 == 1 ? 2'b11 : 2'b10;
    foreach (w[k]) void'(env.plan_trigger(w[k]));
    env.evaluate();
    expected = '{0, axi, axi, axi, axi, 0};
    check_plan("rejected_chain", expected);
    env.run(1'b0);
    if (!env.model_only) begin
      for (int k = 1; k <= 5; k++) begin
        request[k] = env.mem.ar_at.exists(table_addr(f, k)) ? env.mem.ar_at[table_addr(f, k)] : -1;
        rejected_at[k-1] = env.mem.delivered_at.exists(table_addr(f, k - 1)) ?
            env.mem.delivered_at[table_addr(f, k-1)] : -1;
        nbf_log::info(
            $sformatf(
            "rejected_chain: table %0d requested at index %0d", k, (request[k] - env.adc.base) / 2
            ));
      end

      // Tables 2 to 4 follow each rejection at once
      for (int k = 2; k <= 4; k++) begin
        if (rejected_at[k-1] < 0 || request[k] < rejected_at[k-1]
            || request[k] > rejected_at[k-1] + 2 * longint'(env.mem.latency) + 16)
          nbf_log::error($sformatf(
                         "rejected_chain: table %0d requested at cycle %0d, table %0d rejected at cycle %0d",
                         k,
                         request[k],
                         k - 1,
                         rejected_at[k-1]
                         ));
      end

      // Table 5 waits for line 1's trigger to free a descriptor
      if (request[5] < env.adc.base + 2 * longint'(w[1])
          || request[5] > env.adc.base + 2 * longint'(w[1]) + 32)
        nbf_log::error($sformatf(
                       "rejected_chain: table 5 requested at index %0d, line 1 triggered at %0d",
                       (request[5] - env.adc.base) / 2,
                       w[1]
                       ));
    end
    env.finish();
  endtask

  // Retirements and a commit while rejected tables of untriggered lines are held
  task rejected_held();
    int len = 300;
    int period = 650;
    int w0 = 40;
    int commit_at = 1985;
    bit [15:0] retired = 16'((1 << FlagMissingTrigger) | (1 << FlagTableAxi));
    bit [15:0] expected[$];
    nbf_frame f;
    nbf_frame g;
    if (!require(16, 2)) return;
    f = new_frame(1, 1'b0, 0, 16, len);
    g = new_frame(1, 1'b0, 0, 16, len);

    // Table 3 is large, so its fetch still runs when line 1 is retired
    for (int k = 0; k < 7; k++) f.tables.push_back(random_table(f, k == 3 ? 260 : 8));
    for (int k = 0; k < 2; k++) g.tables.push_back(random_table(g, 8));
    env.watchdog = period;
    setup(f, commit_at + len + int'(Lag) + 1500, 1'b0);
    env.place_frame(g);
    env.stim.fill_noise(rng, 6000);
    env.plan_frame_commit(20, f);

    // Lines 1 and 2 are retired while tables 1 and 2 wait rejected ahead of table 3, so both
    // keep TABLE_AXI, and line 3 keeps table 3. Tables 4 and 5 are rejected after line 3's swap, and the commit
    // drops them with table 6.
    foreach (f.tables[k]) begin
      if (k inside {1, 2, 4, 5}) env.mem.resp_map[table_addr(f, k)] = k % 2 == 1 ? 2'b11 : 2'b10;
    end
    void'(env.plan_trigger(w0));
    for (int k = 1; k <= 2; k++) begin
      nbf_line ln = env.plan_retire(w0 + k * period);
      ln.table_rejected = 1'b1;
    end
    void'(env.plan_trigger(w0 + 2 * period + 60));
    env.plan_frame_commit(commit_at, g);
    void'(env.plan_trigger(commit_at + 15));
    env.plan_write(commit_at + 100, RegCtrl, 32'h5);
    env.evaluate();
    expected = '{0, retired, retired, 0, 0};
    check_plan("rejected_held", expected);
    if (env.lines[3].table_index != 3 || env.lines[4].table_index != 0)
      nbf_log::error("rejected_held: planned tables of lines 3 and 4");
    env.run(1'b0);
    if (!env.model_only) begin
      for (int k = 1; k < 7; k++) begin
        longint request = -1;
        if (env.mem.ar_at.exists(table_addr(f, k))) request = env.mem.ar_at[table_addr(f, k)];
        nbf_log::info(
            $sformatf(
            "rejected_held: table %0d requested at index %0d", k, (request - env.adc.base) / 2));
      end
      if (!env.mem.ar_at.exists(table_addr(f, 5)))
        nbf_log::error("rejected_held: table 5 never requested, commit case not run");
    end
    env.finish();
  endtask

  // Retired lines behind one running line keep only the table flags that all of them have
  task retired_runs();
    int len = 2000;
    int period = 700;
    int w1 = 2200;
    int w2 = 4250;
    bit [15:0] missing = 16'(1 << FlagMissingTrigger);
    bit [15:0] retired = 16'((1 << FlagMissingTrigger) | (1 << FlagTableAxi));
    bit [15:0] expected[$];
    nbf_frame f;
    if (!require(16, 2)) return;
    f = new_frame(1, 1'b0, 0, 16, len);
    for (int k = 0; k < 8; k++) f.tables.push_back(random_table(f, 8));
    env.watchdog = period;
    setup(f, w2 + len + int'(Lag) + 1000, 1'b0);
    env.stim.fill_noise(rng, 6000);
    env.plan_frame_commit(20, f);

    // Lines 1 to 3 join the run of line 0 with a rejected, a good and a rejected table, so
    // none of them keeps TABLE_AXI. Lines 5 and 6 join line 4 with two rejected tables and
    // both keep it. Each rejection comes hundreds of periods before its retirement.
    foreach (f.tables[k]) begin
      if (k inside {1, 3, 5, 6}) env.mem.resp_map[table_addr(f, k)] = 2'b10;
    end
    void'(env.plan_trigger(40));
    for (int k = 1; k <= 3; k++) begin
      nbf_line ln = env.plan_retire(40 + k * period);
      ln.table_rejected = k != 2;
    end
    void'(env.plan_trigger(w1));
    for (int k = 1; k <= 2; k++) begin
      nbf_line ln = env.plan_retire(w1 + k * period);
      ln.table_rejected = 1'b1;
    end
    void'(env.plan_trigger(w2));
    env.plan_write(w2 + 100, RegCtrl, 32'h5);
    env.evaluate();
    expected = '{0, missing, missing, missing, 0, retired, retired, 0};
    check_plan("retired_runs", expected);

    // The model leaves the flags of a mixed run open, and here the run is known
    for (int j = 1; j <= 3; j++) env.lines[j].dont_care = 16'(1 << FlagNotReady);
    env.run();
  endtask

  // Lines whose tables were rejected and that are then emptied carry only ABORTED and EMPTY
  task empty_rejected();
    int len = 300;
    int w[6];
    int hold;
    bit [15:0] empty = 16'((1 << FlagAborted) | (1 << FlagEmpty));
    bit [15:0] expected[$];
    nbf_frame f;
    if (!require(16, 2)) return;
    f = new_frame(1, 1'b0, 0, 16, len);
    for (int k = 0; k < 6; k++) f.tables.push_back(random_table(f, 12));
    f.stride = 32'h800;

    // Table 1 fails on its header before line 1 is triggered, table 3 fails its CRC after
    w[0] = 40;
    w[1] = 700;
    w[2] = w[1] + 1;
    hold = w[2] + int'(Lag - Gap) + 150;
    w[3] = hold - 3;
    w[4] = hold + 5;
    w[5] = w[4] + len + int'(Gap) + 100;
    setup(f, w[5] + len + int'(Lag) + 700);
    env.stim.fill_noise(rng, 6000);
    env.mem.resp_map[table_addr(f, 1)] = 2'b11;
    flip(table_addr(f, 3), f.tables[3].word_count() - 1, 5);
    env.mem.hold_index[table_addr(f, 3)+32'(8*(f.tables[3].word_count()-1))] = hold;
    foreach (w[k]) void'(env.plan_trigger(w[k], k == 2));
    env.evaluate();
    expected = '{0, empty, 0, empty, 0, 0};
    check_plan("empty_rejected", expected);
    env.run(1'b0);
    if (!env.model_only)
      check_held("empty_rejected", table_addr(f, 3) + 32'(8 * (f.tables[3].word_count() - 1)),
                 hold);
    env.finish();
  endtask

  // The watchdog retires pending lines while a long line is still running
  task watchdog_midline();
    int len = 900;
    int period = 250;
    int w0 = 40;
    bit [15:0] expected[$];
    nbf_frame f;
    if (!require(16, 2)) return;
    f = new_frame(1, 1'b0, 0, 16, len);
    // Table 2 is large, so its fetch is far from done when its line is retired
    for (int k = 0; k < 7; k++) f.tables.push_back(random_table(f, k == 2 ? 260 : 8));
    env.watchdog = period;
    setup(f, w0 + 4 * period + 2 * len + 2000, 1'b0);
    env.stim.fill_noise(rng, 6000);
    env.plan_frame_commit(20, f);

    // Four retirements fall in line 0's lag and outputs, then a trigger, and a stop ends the
    // frame before the watchdog runs out again
    void'(env.plan_trigger(w0));
    for (int k = 1; k <= 4; k++) void'(env.plan_retire(w0 + k * period));
    void'(env.plan_trigger(w0 + 4 * period + 100, 1'b1));
    env.plan_write(w0 + 4 * period + 200, RegCtrl, 32'h5);
    env.evaluate();
    expected = '{
        0,
        16'(1 << FlagMissingTrigger),
        16'(1 << FlagMissingTrigger),
        16'(1 << FlagMissingTrigger),
        16'(1 << FlagMissingTrigger),
        0
    };
    check_plan("watchdog_midline", expected);
    if (env.lines[5].table_index != 5 || env.lines[0].len_eff != len)
      nbf_log::error("watchdog_midline: planned line 5");
    env.run(1'b0);
    if (!env.model_only)
      check_fetch_stopped("watchdog_midline", table_addr(f, 2), f.tables[2].word_count(),
                          index_cycle(w0 + 2 * period + 4) + 16);
    env.finish();
  endtask

  // Reset with a line mid-output, its beats held by the sink and table bursts outstanding,
  // then every port in the first cycle after the internal reset ends
  task reset_all_ports();
    int length = 384;
    int held = 0;
    int cycles = 0;
    bit [31:0] data;
    bit slverr;
    bit ready_seen;
    nbf_frame f;
    if (!require(16, 2)) return;
    f = new_frame(1, 1'b0, 0, NCH, length);
    f.tables.push_back(random_table(f, 8));
    f.tables.push_back(random_table(f, 400));
    env.mem.latency = 150;
    setup(f, 16);
    open_scratch(64, f.length);
    env.sink.mode = ReadyStalls;
    env.sink.stall_every = 1_000_000_000;
    env.sink.stall_len = 1_000_000_000;

    // Table 1 is fetched from line 0's swap while line 0 fills the stalled FIFO
    wait_cycles(400);
    pulse_trigger();
    while ((held < 64 || env.mem.inflight.size() == 0) && cycles < 6000) begin
      @(env.sink.vif.cb);
      cycles++;
      held = env.sink.vif.cb.tvalid === 1'b1 ? held + 1 : 0;
    end
    if (held < 64 || env.mem.inflight.size() == 0)
      nbf_log::error($sformatf(
                     "traffic before the reset: tvalid held %0d cycles, %0d bursts outstanding",
                     held,
                     env.mem.inflight.size()
                     ));

    first_cycle_checked = 1'b0;
    fork
      apply_reset(5);
      begin
        wait (env.ctl.block_rst_n === 1'b0);
        env.sink.mode = ReadyAlways;
        env.apb.write(RegFrameLength, 32'd777);
      end
      begin
        wait (env.ctl.rst_n === 1'b0);
        wait (env.ctl.rst_n === 1'b1);
        wait (env.ctl.block_rst_n === 1'b1);
        @(negedge env.ctl.clk);
        first_cycle_checked = 1'b1;
        ready_seen = env.apb.vif.pready === 1'b1;
        if (env.apb.vif.psel !== 1'b1 || env.apb.vif.penable !== 1'b1 || env.apb.vif.pwrite !== 1'b1)
          nbf_log::error("apb: held write not in its access phase in the first cycle after reset");
        if (env.mem.vif.rready !== 1'b1)
          nbf_log::error("rready low in the first cycle after reset");
        if (env.mem.vif.arvalid !== 1'b0)
          nbf_log::error("arvalid high in the first cycle after reset");
        if (env.sink.vif.tready !== 1'b1)
          nbf_log::error("sink not ready in the first cycle after reset");
        if (env.sink.vif.tvalid !== 1'b0)
          nbf_log::error("tvalid high in the first cycle after reset");
        if (env.apb.vif.irq !== 1'b0) nbf_log::error("irq high in the first cycle after reset");
        env.trig.vif.trig = 1'b1;
        env.adc.vif.adc_valid = '1;
        env.adc.vif.adc_data = {NCH{16'h1FFF}};
        @(negedge env.ctl.clk);
        env.trig.vif.trig = 1'b0;
        env.adc.vif.adc_data = '0;
        if (!ready_seen) late_ready("held write", 1);
      end
    join
    if (!first_cycle_checked) nbf_log::error("first cycle after reset not checked");

    // Nothing stale comes out and nothing is read before the next commit
    idle_stop = 1'b0;
    fork
      watch_idle();
    join_none
    held_read(RegFrameLength, data, slverr);
    if (data !== 32'd777 || slverr !== 1'b0)
      nbf_log::error($sformatf("apb: FRAME_LENGTH reads 0x%08h after the first-cycle write", data));
    env.apb.check(RegStatus, 32'h0);
    env.apb.check(RegCurrent, 32'h0);
    env.apb.check(RegIrqStatus, 32'h0);
    env.apb.check(RegCntBase, 32'h0);
    wait_cycles(300);
    idle_stop = 1'b1;
    wait_cycles(1);
    if (stale_beats != 0)
      nbf_log::error($sformatf("%0d stream beats after the reset", stale_beats));
    if (early_reads != 0) nbf_log::error("read issued after the reset before a commit");

    env.mem.latency = 64;
    restart_clean(256, 16);
    env.finish();
  endtask

endclass
