// Transmit tests, selected by +TEST
class nbf_tx_tests;
  nbf_tx_env env;
  nbf_tx_rng rng;
  int region;

  function new(nbf_tx_env env);
    this.env = env;
    rng = env.rng;
  endfunction

  task run(string name);
    bit found = 1'b1;
    env.start();
    case (name)
      "normal_frame": normal_frame();
      "min_interval": min_interval();
      "longest_delay": longest_delay();
      "longest_wave": longest_wave();
      "invert": invert();
      default: run_more(name, found);
    endcase
    if (!found) nbf_tx_log::error($sformatf("unknown test %s", name));
    env.finish();
  endtask

  virtual task run_more(string name, output bit found);
    found = 1'b0;
  endtask

  // Frames and descriptors
  function nbf_tx_frame new_frame(int events, int repeats = 1);
    nbf_tx_frame f = new();
    region++;
    f.base = 32'h0010_0000 * 32'(region) + 32'h100 * 32'(rng.range(0, 15));
    f.stride = 32'h100 * 32'(rng.range(1, 3));
    f.events = events;
    f.repeats = repeats;
    return f;
  endfunction

  // A good descriptor for event k, slack cycles above its shortest interval
  function nbf_tx_desc good_desc(nbf_tx_frame f, int k, int nsteps = 0, int max_hold = 8,
                                 int max_delay = 300, int slack = -1);
    nbf_tx_desc d = new();
    int shortest;
    d.index = 16'(k);
    if (nsteps == 0) nsteps = rng.range(1, 12);
    d.random_wave(rng, nsteps, max_hold, f.dead_time, f.max_on);
    d.random_elements(rng, max_delay);
    d.invert = rng.chance(30);
    d.rx_trig = rng.chance(80);
    shortest = d.min_interval(env.nch, f.t0_offset);
    if (slack < 0) slack = rng.range(0, 200);
    d.interval = 24'(shortest + slack);
    if (f.align && d.interval[0]) d.interval++;
    return d;
  endfunction

  function void fill_good(nbf_tx_frame f, int max_delay = 300, int max_hold = 8);
    f.descs.delete();
    for (int k = 0; k < f.events; k++) f.descs.push_back(good_desc(f, k, 0, max_hold, max_delay));
  endfunction

  task finish_frame(longint timeout = 2_000_000);
    env.wait_quiet(timeout);
    env.read_all();
    env.drain_log();
    env.read_all();
  endtask

  function int count_not_ready();
    return env.model.count_flag(0);
  endfunction

  // Tests
  task normal_frame();
    nbf_tx_frame f = new_frame(4, 2);
    fill_good(f);
    f.t0_offset = 20;
    env.run_frame(f);
    env.wait_slots(8);
    finish_frame();
    env.expect_that(env.model.count_fired() == 8, "all eight events fire");
  endtask

  // 256-cycle slots with a 64-cycle read latency must never find a descriptor late
  task min_interval();
    nbf_tx_frame f = new_frame(16, 4);
    env.mem.latency = 64;
    for (int k = 0; k < f.events; k++) begin
      nbf_tx_desc d = good_desc(f, k, 0, 6, 120, 0);
      d.interval = 256;
      f.descs.push_back(d);
    end
    foreach (f.descs[k]) env.expect_that(f.descs[k].min_interval(env.nch, 0) <= 256, "span fits 256");
    env.run_frame(f);
    env.wait_slots(64);
    finish_frame();
    $display("MEASURED min_interval NOT_READY %0d of %0d slots", count_not_ready(),
             env.model.slots.size());
    env.expect_that(env.model.slots.size() == 64, "64 slots");
    env.expect_that(count_not_ready() == 0, "no NOT_READY at 256-cycle slots");
    env.expect_that(env.model.count_fired() == 64, "every event fires");
  endtask

  // Largest delay on the first, a middle and the last element
  task longest_delay();
    nbf_tx_frame f = new_frame(2, 1);
    for (int k = 0; k < 2; k++) begin
      nbf_tx_desc d = good_desc(f, k, 4, 8, 50);
      d.enable[0] = 1;
      d.delay[0] = k == 0 ? 13'd8191 : 13'd0;
      d.enable[env.nch/2] = 1;
      d.delay[env.nch/2] = 13'd4000;
      d.enable[env.nch-1] = 1;
      d.delay[env.nch-1] = k == 0 ? 13'd0 : 13'd8191;
      d.interval = 24'(d.min_interval(env.nch, 0));
      f.descs.push_back(d);
    end
    env.run_frame(f);
    env.wait_slots(2);
    finish_frame();
    env.expect_that(env.model.count_fired() == 2, "both events fire");
  endtask

  // 32 steps of 63, driving for at most MAX_ON
  task longest_wave();
    nbf_tx_frame f = new_frame(2, 1);
    f.dead_time = 15;
    for (int k = 0; k < 2; k++) begin
      nbf_tx_desc d = new();
      d.index = 16'(k);
      d.steps = 32;
      for (int i = 0; i < 32; i++) begin
        d.hold[i]  = 6'd63;
        d.level[i] = i % 2 == 1 ? 2'd0 : (i % 4 == 0 ? 2'd1 : 2'd2);
        if (k == 1 && i % 8 == 6) d.level[i] = 2'd3;
      end
      d.random_elements(rng, 100);
      d.invert = k == 1;
      d.interval = 24'(d.min_interval(env.nch, 0));
      env.expect_that(d.length() == 2016, "waveform of 2016 cycles");
      f.descs.push_back(d);
    end
    env.run_frame(f);
    env.wait_slots(2);
    finish_frame();
    env.expect_that(env.model.count_fired() == 2, "both events fire");
  endtask

  task invert();
    nbf_tx_frame f = new_frame(6, 1);
    fill_good(f);
    foreach (f.descs[k]) f.descs[k].invert = k % 2 == 0;
    env.run_frame(f);
    env.wait_slots(6);
    finish_frame();
    env.expect_that(env.model.count_fired() == 6, "every event fires");
  endtask
endclass
