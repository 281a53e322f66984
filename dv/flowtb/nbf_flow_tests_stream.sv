// Stream tests: output stalls, back-to-back and shortest lines, long lines, invalid
// members, line gaps, numbers unchecked and the full-rate throughput
class nbf_flow_tests_stream extends nbf_flow_tests;
  function new(nbf_flow_env env);
    super.new(env);
  endfunction

  virtual task run_more(string name, output bit found);
    found = 1'b1;
    case (name)
      "output_stalls": output_stalls();
      "back_to_back": back_to_back();
      "long_lines": long_lines();
      "invalid_members": invalid_members();
      "line_gaps": line_gaps();
      "numbers_unchecked": numbers_unchecked();
      "throughput": throughput();
      "credit_stalls": credit_stalls();
      "extremes": extremes();
      default: super.run_more(name, found);
    endcase
  endtask

  // Input held no more than the ideal block would hold it, with a few cycles a line
  // for the FIFO's own latency. The ideal block has no output credits, so the check
  // is skipped where they can bind (4 beats out for every input beat).
  function void check_hold(string name, int slack_per_line, bit credits_free = 1);
    longint allowed = env.mon.ideal_hold + slack_per_line * env.model.input_lines;
    $display("MEASURED %s input_hold=%0d with_output_ready=%0d longest=%0d ideal=%0d allowed=%0d",
             name, env.mon.hold_cycles, env.mon.hold_cycles_ready, env.mon.longest_hold,
             env.mon.ideal_hold, allowed);
    if (credits_free)
      env.expect_that(env.mon.hold_cycles_ready <= allowed, $sformatf(
                      "input held %0d cycles with the output ready, the stated cost allows %0d",
                      env.mon.hold_cycles_ready,
                      allowed
                      ));
  endfunction

  // Stalls of every length from 1 to 64 cycles and longer ones, then random tready
  task output_stalls();
    nbf_flow_cfg c = random_cfg(2, 2);
    int long_stalls[5] = '{100, 200, 500, 1000, 3000};
    longint t;
    c.beams = max_beams();
    c.decim = 2;
    c.flow_length = rng.range(100, 300);
    c.flow_start = rng.range(0, 20);
    design_fir(c, 0.8);
    align_line();
    start_frames(c);
    fork
      env.reader(300);
    join_none
    t = env.now() + 400;
    for (int length = 1; length <= 64; length++) begin
      env.sink.stall(t, length);
      t += length + rng.range(2, 40);
    end
    foreach (long_stalls[i]) begin
      env.sink.stall(t, long_stalls[i]);
      t += long_stalls[i] + rng.range(100, 600);
    end
    play(c, 3 * c.frame_size(), 5);
    env.wait_until(t);
    env.sink.ready_percent = 50;
    play(c, c.frame_size(), 5);
    env.wait_drained();
    env.sink.ready_percent = 100;
    stop_and_check();
    $display("MEASURED output_stalls stall_cycles=%0d input_hold=%0d", env.sink.stall_cycles,
             env.mon.hold_cycles);
    env.expect_that(env.sink.stall_cycles > 8000, "the stalls were played");
    env.expect_that(env.mon.hold_cycles > 0, "the stalls reached the input");
  endtask

  // Lines of 0 and 1 data beats back to back at one beat a cycle, shortest windows
  task back_to_back();
    for (int round = 0; round < 3; round++) begin
      nbf_flow_cfg c = random_cfg(rng.range(1, 4), rng.range(1, 3), rng.range(2, 4), 1);
      int count;
      c.flow_length = 1;
      c.flow_start  = round == 0 ? 0 : rng.range(0, 3);
      if (round == 0) align_line();
      start_frames(c);
      env.mon.ideal_on = 1'b1;
      count = 3 * c.frame_size();
      for (int k = 0; k < count; k++) begin
        bit [15:0] n = take_no();
        int beats = rng.one_of(0, 1, rng.range(2, 3 * c.decim), c.decim * (c.flow_start + 1));
        nbf_flow_src_line l = make_line(beats, n, 0, 20000, 0.2, 0.3 * k);
        l.spacing = 1;
        send(l, 0);
      end
      env.wait_drained();
      env.mon.ideal_on = 1'b0;
      stop_and_check();
    end
    check_hold("back_to_back", 2);
  endtask

  // Over 16,384 data beats as an I/Q line and as members, and exactly 16,384
  task long_lines();
    nbf_flow_cfg c = random_cfg(1, 1, 2, 1);
    int lengths[6] = '{16384 + 37, 16384, 16400, 16385, 16384, 20000};
    c.beams = max_beams();
    c.decim = 2;
    c.flow_start = 8100;
    c.flow_length = 92;
    c.range_avg = 2;
    design_fir(c, 0.9);
    c.origin = int'(next_no + 1);
    align_line();
    start_frames(c);
    foreach (lengths[i]) send(make_line(lengths[i], take_no(), 0, 9000, 0.05, 0.2 * i), 10);
    play(c, c.frame_size(), 0);
    stop_and_check();
    env.expect_that(env.model.lines.size() >= 4, "I/Q and flow lines after long lines");
    foreach (env.model.lines[i]) begin
      if (i == 0) env.expect_that(env.model.lines[i].flags[1], "LONG_LINE on the I/Q line");
      if (i == 1) env.expect_that(env.model.lines[i].flags[1], "LONG_LINE on the flow line");
    end
  endtask

  // Upstream flags in and out of INVALID_MASK on members and I/Q lines
  task invalid_members();
    align_line();
    for (int round = 0; round < 3; round++) begin
      nbf_flow_cfg c = random_cfg(rng.range(1, 3), rng.range(1, 3));
      if (round == 1) c.invalid_mask = 'h0001;
      start_frames(c);
      play(c, 2 * c.frame_size(), 0, 25);
      stop_and_check();
    end
    env.expect_that(env.model.regs.total_events.exists(EvOutLine), "output lines");
  endtask

  // Missing lines with CHECK_NUMBERS: in packets, across packets and frames, and long gaps
  task line_gaps();
    align_line();
    fork
      env.reader();
    join_none
    next_no = 16'(rng.range(100, 1000));
    for (int round = 0; round < 4; round++) begin
      nbf_flow_cfg c = random_cfg(rng.range(1, 4), rng.range(1, 3), rng.range(3, 8));
      int count;
      start_frames(c);
      count = 4 * c.frame_size();
      for (int k = 0; k < count; k++) begin
        int missing = 0;
        if (rng.chance(12))
          missing = rng.chance(
              80
          ) ? rng.range(
              1, 2 * c.ensemble
          ) : (rng.chance(
              70
          ) ? rng.range(
              50, 3000
          ) : rng.range(
              30000, 65534
          ));
        send(make_line(line_beats(c, 1'b1, 0), take_no(missing), 0, 12000, 0.1, 0.25 * k));
      end
      stop_and_check();
    end
    env.expect_that(env.model.gaps > 6, "gaps found");
  endtask

  // CHECK_NUMBERS clear: the first line after ENABLE is at position 0 and nothing is checked
  task numbers_unchecked();
    align_line();
    for (int round = 0; round < 3; round++) begin
      nbf_flow_cfg c = random_cfg(rng.range(1, 3), rng.range(1, 2));
      int count = 2 * c.frame_size();
      start_frames(c, 1'b0);
      for (int k = 0; k < count; k++)
      send(make_line(
           line_beats(
               c, 1'b1, 0
           ),
           take_no(
               rng.chance(20) ? rng.range(1, 9) : 0
           ),
           0,
           9000,
           0.1,
           0.3 * k
           ));
      stop_and_check();
    end
    env.expect_that(env.model.gaps == 0, "no gap checked");
  endtask

  // Four beams (the build's most), decimation 2, the largest window, lines as the receive
  // beamformer sends them: one beat every 2 cycles and 17 sample periods between lines
  task throughput();
    nbf_flow_cfg c = random_cfg(4, 2, 8, 2);
    int count;
    c.beams = max_beams();
    c.decim = 2;
    c.flow_start = 0;
    c.flow_length = 512;
    c.range_avg = 1;
    design_fir(c, 0.8);
    c.origin = int'(next_no + 1);
    align_line();
    start_frames(c);
    env.wait_cycles(100);
    env.mon.ideal_on = 1'b1;
    count = 2 * c.frame_size();
    for (int k = 0; k < count; k++) begin
      nbf_flow_src_line l = make_line(1100, take_no(), 0, 15000, 0.13, 0.35 * k);
      l.spacing = 2;
      send(l, 30);
    end
    env.wait_drained();
    env.mon.ideal_on = 1'b0;
    $display("MEASURED throughput input_hold=%0d longest=%0d ideal=%0d lines=%0d beats=%0d",
             env.mon.hold_cycles, env.mon.longest_hold, env.mon.ideal_hold, count,
             env.mon.in_beats);
    env.expect_that(
        env.mon.hold_cycles == 0, $sformatf(
        "input never held at full rate with the output ready (held %0d cycles)", env.mon.hold_cycles
        ));
    stop_and_check();
    env.expect_that(env.model.flow_lines == 4, "four flow lines of 512 depths");
  endtask

  // Windows that end with every member, so the last member's end-of-line beat owes
  // its 4 last outputs and the end-of-line beat, short I/Q lines right behind, and
  // tready low half the time with long stalls in between
  task credit_stalls();
    align_line();
    for (int round = 0; round < 3; round++) begin
      nbf_flow_cfg c = random_cfg(rng.range(1, 3), rng.range(1, 2), rng.range(2, 5), 1);
      int count;
      longint t;
      c.beams = max_beams();
      c.decim = 2;
      c.flow_start = rng.range(0, 8);
      c.flow_length = rng.range(10, 40);
      c.origin = int'(next_no);
      start_frames(c);
      env.sink.ready_percent = rng.range(20, 60);
      t = env.now() + 200;
      repeat (6) begin
        int length = rng.range(50, 400);
        env.sink.stall(t, length);
        t += length + rng.range(200, 900);
      end
      count = 4 * c.frame_size();
      for (int k = 0; k < count; k++) begin
        int p = k % c.frame_size();
        int beats = p < c.iq_lines ? rng.range(
            0, 3
        ) : 2 * (c.flow_start + c.flow_length) - rng.range(
            0, 1
        );
        nbf_flow_src_line l = make_line(beats, take_no(), 0, 16000, 0.2, 0.7 * p);
        l.spacing = 1;
        send(l, 0);
      end
      env.wait_drained();
      env.sink.ready_percent = 100;
      stop_and_check();
    end
    env.expect_that(env.sink.stall_cycles > 1000, "tready stalls played");
  endtask

  // Full-scale inputs and coefficients, saturating decimators, zero and opposite
  // sums, a half-turn phase and the largest power sums
  task extremes();
    align_line();
    for (int round = 0; round < 6; round++) begin
      nbf_flow_cfg c = random_cfg(2, 1, 4, 1);
      int count;
      c.beams = max_beams();
      c.decim = rng.one_of(2, 4, 8);
      c.flow_start = 0;
      c.flow_length = 16;
      c.range_avg = 8;
      c.threshold = 16'hFFFF;
      c.origin = int'(next_no);
      c.demod = round % 2 == 0 ? 0 : 'h80_0000;
      for (int k = 0; k < 64; k++) begin
        case (round)
          0, 1: c.coef[k] = 32767;
          2: c.coef[k] = k % 2 ? 16'h8000 : 32767;
          3: c.coef[k] = 0;
          default: c.coef[k] = k == 4 * c.decim - 1 ? 32767 : 0;
        endcase
      end
      if (round >= 4) begin
        c.wall_taps = 3;
        c.ensemble  = 16;
        c.wall_coef = round == 4 ? 'h1E1 : 'h000;
      end
      start_frames(c);
      count = 2 * c.frame_size();
      for (int k = 0; k < count; k++) begin
        int p = k % c.frame_size();
        int member = p - c.iq_lines;
        int beats = c.decim * (c.flow_start + c.flow_length) + 3;
        nbf_flow_src_line l = new();
        for (int i = 0; i < beats; i++) begin
          bit [15:0] x;
          case (round)
            0: x = 16'h7FFF;
            1: x = 16'h8000;
            2: x = i % 2 ? 16'h8000 : 16'h7FFF;
            3: x = 16'(rng.next());
            4: x = member % 2 ? 16'h8001 : 16'h7FFF;
            default: x = (member % 2) ^ (i % 2) ? 16'h8000 : 16'h7FFF;
          endcase
          l.data.push_back({4{x}});
        end
        l.eol = {32'd0, 16'(rng.next()), take_no()};
        send(l, 2);
      end
      stop_and_check();
    end
    env.expect_that(env.model.regs.counters[CntDamaged] > 0 || env.model.regs.total_events.exists(
                    EvOutLine), "lines given");
  endtask
endclass
