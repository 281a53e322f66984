// Table fetch timing tests at the top level
class nbf_tests_fetch extends nbf_tests_line;

  function new(nbf_env env);
    super.new(env);
  endfunction

  virtual task run_extra(string name, output bit found);
    found = 1'b1;
    case (name)
      "fetch_after_small": fetch_after_small();
      default: super.run_extra(name, found);
    endcase
  endtask

  // Two short lines with tiny tables, then the largest table at the shortest period it is
  // promised. The tiny tables sit on 512-byte boundaries, where four full bursts would fit,
  // and have no segments, so one read latency brings each of them.
  task fetch_after_small();
    int small_len = 30;
    int large_period = 2500 + 4;
    int w0[3];
    int words;
    longint swap_cycle;
    longint last_cycle;
    longint first_ar;
    bit [31:0] last_addr;
    nbf_frame short_frame;
    nbf_frame large_frame;
    if (!require(64, 4)) return;

    short_frame = new_frame(0, 1'b1, 0, 16, small_len);
    short_frame.base = 32'h0030_0000;
    short_frame.stride = 32'h200;
    for (int k = 0; k < 2; k++) short_frame.tables.push_back(random_table(short_frame, 0));
    large_frame = new_frame(2, 1'b0, 0, 64, 256);
    large_frame.base = 32'h0040_0000;

    // The second table keeps the fetch after line 2 away from the measured addresses
    for (int k = 0; k < 2; k++)
      large_frame.tables.push_back(random_table(large_frame, 512, 1500, 6000, 50));
    words = large_frame.tables[0].word_count();
    if (words != 4866) nbf_log::error($sformatf("fetch_after_small: table has %0d words", words));
    if (short_frame.tables[0].word_count() != 10)
      nbf_log::error(
          $sformatf(
          "fetch_after_small: tiny table has %0d words", short_frame.tables[0].word_count()));

    env.mem.latency = 64;
    setup(short_frame, 4 * Lag + large_period + 1600);
    env.place_frame(large_frame);
    env.stim.fill_noise(rng, 6000);

    // Line 1 follows line 0 after its length and the gap, 46 periods, which leaves its table
    // about six periods to spare at a latency of 64 cycles. The large frame is committed
    // after line 1's trigger, so line 2 takes the largest table at line 1's swap.
    w0[0] = first_trigger(short_frame.tables[0]);
    w0[1] = w0[0] + small_len + Gap;
    w0[2] = w0[1] + large_period;
    void'(env.plan_trigger(w0[0]));
    void'(env.plan_trigger(w0[1]));
    env.plan_frame_commit(w0[1] + 20, large_frame);
    void'(env.plan_trigger(w0[2]));
    env.evaluate();
    env.expect_clean();
    env.run(1'b0);

    // Measured from the start of line 1's swap period, when the fetch may begin
    swap_cycle = env.adc.base + 2 * longint'(w0[1] + Lag - Gap);
    last_addr  = large_frame.base + 32'(8 * (words - 1));
    first_ar   = env.mem.ar_at.exists(large_frame.base) ? env.mem.ar_at[large_frame.base] : -1;
    last_cycle = env.mem.delivered_at.exists(last_addr) ? env.mem.delivered_at[last_addr] : -1;
    if (first_ar < 0 || last_cycle < 0) begin
      nbf_log::error("fetch_after_small: the largest table never arrived whole");
    end else begin
      nbf_log::info($sformatf(
                    "fetch_after_small: largest table fetched in %0d sample periods from the swap, first burst %0d cycles after it",
                    (last_cycle - swap_cycle) / 2,
                    first_ar - swap_cycle
                    ));
      if ((last_cycle - swap_cycle) / 2 >= 2500)
        nbf_log::error($sformatf(
                       "fetch_after_small: largest table took %0d sample periods",
                       (last_cycle - swap_cycle) / 2
                       ));
    end
    env.finish();
  endtask

endclass
