// Stimulus helpers and the B-mode and flow frame tests, selected by +TEST
class nbf_flow_tests;
  nbf_flow_env env;
  nbf_flow_rng rng;
  bit [15:0] next_no;
  real pi = 3.14159265358979323846;

  // Damage the tests put in on purpose, by input line number
  int damaged_in[int];

  // Numbers of the lines given to the source, in order
  bit [15:0] sent_no[$];

  function new(nbf_flow_env env);
    this.env = env;
    rng = env.rng;
  endfunction

  task run(string name);
    bit found = 1'b1;
    env.start();
    next_no = 16'(rng.range(0, 65535));
    case (name)
      "bmode_frames": bmode_frames();
      "flow_ensembles": flow_ensembles();
      "mixed_frames": mixed_frames();
      default: run_more(name, found);
    endcase
    if (!found) nbf_flow_log::error($sformatf("unknown test %s", name));
    env.finish();
  endtask

  virtual task run_more(string name, output bit found);
    found = 1'b0;
  endtask

  // Settings

  // Low-pass FIR of 8D taps with a gain near gain, and junk in the unused entries
  function void design_fir(nbf_flow_cfg c, real gain);
    int taps = 8 * c.decim;
    real proto[64];
    real sum = 0.0;
    for (int k = 0; k < taps; k++) begin
      real n = k - (taps - 1) / 2.0;
      real x = pi * n / c.decim;
      real window = 0.54 - 0.46 * $cos(2.0 * pi * k / (taps - 1));
      proto[k] = (x == 0.0 ? 1.0 : $sin(x) / x) * window;
      sum += proto[k];
    end
    for (int k = 0; k < 64; k++) begin
      if (k < taps) begin
        real v = proto[k] * gain * 32768.0 / sum;
        if (v > 32767.0) v = 32767.0;
        if (v < -32768.0) v = -32768.0;
        c.coef[k] = int'(16'($rtoi(v < 0 ? v - 0.5 : v + 0.5)));
      end else begin
        c.coef[k] = rng.range(0, 65535);
      end
    end
  endfunction

  function int max_beams();
    return env.nbeam >= 4 ? 4 : env.nbeam;
  endfunction

  function int pick_beams();
    if (env.nbeam >= 4) return rng.one_of(1, 2, 4);
    if (env.nbeam >= 2) return rng.one_of(1, 2);
    return 1;
  endfunction

  function int random_wall(int taps);
    int c[3];
    int sum;
    do begin
      sum = 0;
      foreach (c[k]) begin
        c[k] = rng.range(-4, 3);
        if (k < taps) sum += c[k] < 0 ? -c[k] : c[k];
      end
    end while (sum > 4 || (c[0] == 0 && c[1] == 0 && c[2] == 0));
    if (taps >= 2 && rng.chance(60)) begin
      c[0] = 1;
      c[1] = -1;
      c[2] = 0;
      if (taps == 3) begin
        c[1] = -2;
        c[2] = 1;
      end
    end
    return (c[0] & 7) | (c[1] & 7) << 4 | (c[2] & 7) << 8;
  endfunction

  function nbf_flow_cfg random_cfg(int iq_lines, int packets, int ensemble = 0, int taps = 0);
    nbf_flow_cfg c = new();
    c.beams = pick_beams();
    c.decim = rng.one_of(2, 4, 8);
    c.demod = rng.range(0, 24'hFF_FFFF);
    if (rng.chance(30)) c.demod = rng.one_of(0, 1_747_627, 'h40_0000, 'h80_0000);
    c.iq_lines = iq_lines;
    c.packets = packets;
    c.wall_taps = taps > 0 ? taps : rng.range(1, 3);
    c.ensemble = ensemble > 0 ? ensemble : rng.range(c.wall_taps + 1, 16);
    c.wall_coef = random_wall(c.wall_taps);
    c.flow_length = rng.range(1, 64);
    c.flow_start = rng.range(0, 40);
    c.range_avg = rng.one_of(1, 2, 4, 8);
    c.threshold = rng.chance(50) ? 0 : rng.range(0, 12000);
    c.invalid_mask = rng.chance(70) ? 'h20DF : rng.range(0, 65535);
    c.origin = rng.range(0, 65535);
    design_fir(c, rng.chance(20) ? 1.8 : 0.4 + rng.range(0, 60) / 100.0);
    return c;
  endfunction

  // Lines

  // Echo with a per-beam phase, a Doppler phase per member and some noise; lanes
  // at or above the beam count carry junk
  function void fill(nbf_flow_src_line l, int beats, int beams, int amp, real freq, real phase);
    for (int i = 0; i < beats; i++) begin
      bit [63:0] w;
      for (int b = 0; b < 4; b++) begin
        real v = amp * $cos(
            2.0 * pi * freq * i + phase + 0.9 * b
        ) + (rng.range(
            -100, 100
        ) * amp) / 800.0;
        int s;
        if (v > 32767.0) v = 32767.0;
        if (v < -32768.0) v = -32768.0;
        s = $rtoi(v);
        w[16*b+:16] = b < beams ? 16'(s) : 16'(rng.next());
      end
      l.data.push_back(w);
    end
  endfunction

  function nbf_flow_src_line make_line(int beats, bit [15:0] number, bit [15:0] up = 0,
                                       int amp = 12000, real freq = 0.07, real phase = 0.0);
    nbf_flow_src_line l = new();
    fill(l, beats, 4, amp, freq, phase);
    l.eol = {16'(rng.next()), up, 16'(rng.next()), number};
    return l;
  endfunction

  // A line that only carries its end-of-line beat
  function nbf_flow_src_line eol_line(bit [15:0] number, bit [15:0] up = 0);
    nbf_flow_src_line l = new();
    l.eol = {16'(rng.next()), up, 16'(rng.next()), number};
    return l;
  endfunction

  // A line with a random gap before it also gets random pauses between its beats
  function void send(nbf_flow_src_line l, int gap = -1);
    l.gap_before = gap >= 0 ? gap : (rng.chance(30) ? rng.range(0, 60) : 0);
    if (gap < 0 && rng.chance(25)) l.pause_percent = rng.range(2, 15);
    sent_no.push_back(l.eol[15:0]);
    env.src.add(l);
  endfunction

  // Source line index of the first line from index from whose position is p
  function int find_position(nbf_flow_cfg c, int from, int p);
    for (int k = from; k < sent_no.size(); k++) if (position_of(c, sent_no[k]) == p) return k;
    nbf_flow_log::error($sformatf("no line at position %0d queued after line %0d", p, from));
    return sent_no.size();
  endfunction

  // Output lines of the model with number n
  function int find_output(bit [15:0] n, output nbf_flow_line_rec_t r);
    int found = 0;
    foreach (env.model.lines[i]) begin
      if (env.model.lines[i].number == n) begin
        r = env.model.lines[i];
        found++;
      end
    end
    return found;
  endfunction

  // Next line number, stepping over missing lines
  function bit [15:0] take_no(int missing = 0);
    bit [15:0] n;
    next_no += 16'(missing);
    n = next_no;
    next_no++;
    return n;
  endfunction

  // Lines from the block's point of view: position of the line with number n
  function int position_of(nbf_flow_cfg c, bit [15:0] n);
    return int'((32'(n) - 32'(c.origin) + 32'd65536) % 32'd65536) % c.frame_size();
  endfunction

  // Data beats of a line: members usually cover the window, and now and then not
  function int line_beats(nbf_flow_cfg c, bit flow, int short_percent = 5);
    int full = c.decim * (c.flow_start + c.flow_length);
    if (!flow) return rng.chance(10) ? rng.range(0, 8) : rng.range(1, 700);
    if (rng.chance(short_percent)) return rng.range(0, full);
    return full + rng.range(0, 3 * c.decim);
  endfunction

  // Count lines from the current number, with Doppler along each packet
  task play(nbf_flow_cfg c, int count, int short_percent = 5, int invalid_percent = 0);
    real doppler = rng.range(-300, 300) / 1000.0;
    real freq = rng.range(5, 45) / 100.0;
    for (int k = 0; k < count; k++) begin
      bit [15:0] n = take_no();
      int p = position_of(c, n);
      bit flow = p >= c.iq_lines;
      int member = flow ? (p - c.iq_lines) % c.ensemble : 0;
      bit [15:0] up = 0;
      nbf_flow_src_line l;
      if (invalid_percent > 0 && rng.chance(invalid_percent)) begin
        up = 16'(1 << rng.range(0, 15));
        damaged_in[int'(n)] = 1;
      end
      l = make_line(
          line_beats(
              c, flow, short_percent
          ),
          n,
          up,
          rng.one_of(
              300, 4000, 16000, 30000
          ),
          freq,
          doppler * member
      );
      send(l);
    end
  endtask

  // One line the block discards, so that the frame aligns from its number
  task align_line();
    send(make_line(rng.range(0, 20), take_no()), 0);
  endtask

  // From reset or idle: settings, commit, ENABLE, with the source quiet
  task start_frames(nbf_flow_cfg c, bit check = 1);
    env.wait_drained();
    env.write_cfg(c);
    env.commit(0, check);
    env.ctrl(1, 0, check);
  endtask

  // Stop, wait for idle and read everything back
  task stop_and_check();
    env.settle();
    env.ctrl(0, 0, env.model.regs.check_numbers);
    env.wait_status_idle();
    env.wait_cycles(620);
    env.read_all();
    env.drain_log();
    env.read_all();
  endtask

  // Tests

  // Every decimation at every beam count, two frames each
  task bmode_frames();
    int beam_list[$] = {1};
    if (env.nbeam >= 2) beam_list.push_back(2);
    if (env.nbeam >= 4) beam_list.push_back(4);
    align_line();
    foreach (beam_list[bi]) begin
      for (int di = 0; di < 3; di++) begin
        nbf_flow_cfg c = random_cfg(rng.range(2, 6), 0);
        c.beams = beam_list[bi];
        c.decim = 2 << di;
        design_fir(c, 0.5 + rng.range(0, 50) / 100.0);
        start_frames(c);
        play(c, 2 * c.frame_size());
        stop_and_check();
      end
    end
    env.expect_that(env.model.iq_lines >= 9 * beam_list.size(), "I/Q lines at every setting");
  endtask

  // Ensembles of 2 and 16, every wall filter length and range average, windows at
  // the start and the end of the line
  task flow_ensembles();
    int combos[9][3] = '{
        '{2, 1, 1},
        '{16, 1, 2},
        '{16, 2, 4},
        '{16, 3, 8},
        '{2, 1, 8},
        '{16, 3, 1},
        '{4, 2, 2},
        '{16, 2, 1},
        '{16, 3, 8}
    };
    align_line();
    foreach (combos[i]) begin
      nbf_flow_cfg c = random_cfg(1, 2, combos[i][0], combos[i][1]);
      int at_end = i % 2;
      c.range_avg   = combos[i][2];
      c.flow_length = rng.range(8, 48);
      c.flow_start  = at_end ? rng.range(10, 60) : 0;
      if (i == 8) begin
        // The whole ensemble memory: 512 depths of the build's beams
        c.beams = max_beams();
        c.decim = 2;
        c.flow_length = 512;
        c.packets = 1;
        design_fir(c, 0.8);
      end
      c.threshold = rng.range(0, 9000);
      c.origin = int'(next_no);
      start_frames(c);
      if (at_end) begin
        // Every member ends with the window, so the last outputs come with the end-of-line beat
        int count = 2 * c.frame_size();
        for (int k = 0; k < count; k++) begin
          bit [15:0] n = take_no();
          int p = position_of(c, n);
          int beats = p >= c.iq_lines ? c.decim * (c.flow_start + c.flow_length) - rng.range(
              0, c.decim - 1
          ) : rng.range(
              1, 300
          );
          send(make_line(beats, n, 0, rng.one_of(2000, 20000), 0.11, 0.4 * p));
        end
      end else begin
        play(c, 2 * c.frame_size(), 0);
      end
      stop_and_check();
    end
    env.expect_that(env.model.flow_lines >= 17, "flow lines at every setting");
  endtask

  // I/Q lines and packets in random frames
  task mixed_frames();
    next_no = 16'(65535 - rng.range(0, 20));
    align_line();
    fork
      env.reader();
    join_none
    for (int f = 0; f < 6; f++) begin
      nbf_flow_cfg c = random_cfg(rng.range(1, 5), rng.range(1, 3));
      start_frames(c);
      play(c, c.frame_size() + rng.range(c.frame_size() / 2, 2 * c.frame_size()), 10);
      stop_and_check();
    end
    env.expect_that(env.model.flow_lines > 0 && env.model.iq_lines > 0, "both kinds of line");
  endtask
endclass
