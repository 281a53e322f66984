// One test for each finding of the design review, each driving the finding's failing case
class nbf_flow_tests_findings extends nbf_flow_tests_ctrl;
  function new(nbf_flow_env env);
    super.new(env);
  endfunction

  virtual task run_more(string name, output bit found);
    found = 1'b1;
    case (name)
      "f1_gap_packets": f1_gap_packets();
      "f2_reset_align": f2_reset_align();
      "f3_short_member": f3_short_member();
      "f4_order": f4_order();
      "f5_disable_commit": f5_disable_commit();
      default: super.run_more(name, found);
    endcase
  endtask

  function void expect_line(bit [15:0] n, bit kind, bit [15:0] flags, string what);
    nbf_flow_line_rec_t r;
    int found = find_output(n, r);
    env.expect_that(found == 1 && r.kind == kind && r.flags == flags, $sformatf(
                    "%s: line %0d gives %0d output lines, kind %0d flags %04h; wanted kind %0d flags %04h",
                    what,
                    n,
                    found,
                    r.kind,
                    r.flags,
                    kind,
                    flags
                    ));
  endfunction

  function void expect_no_line(bit [15:0] n, string what);
    nbf_flow_line_rec_t r;
    env.expect_that(find_output(n, r) == 0, $sformatf("%s: line %0d gives no output line", what, n
                    ));
  endfunction

  // Packets A and B of 4 members without I/Q lines. Frame 2 loses its line 3, so
  // line 4 ends A and line 5 starts B afresh as its second member. Frame 3 loses
  // lines 2 to 5, so A is lost. Frames 1 and 4 are whole.
  task f1_gap_packets();
    nbf_flow_cfg c = random_cfg(0, 2, 4);
    bit [15:0] base;
    c.flow_start  = rng.range(0, 10);
    c.flow_length = 64;
    c.threshold   = 0;
    align_line();
    base = next_no;
    c.origin = int'(base);
    start_frames(c);
    for (int k = 0; k < 32; k++) begin
      bit lost = k == 11 || (k >= 18 && k <= 21);
      bit [15:0] n = take_no();
      if (!lost)
        send(make_line(
             c.decim * (c.flow_start + c.flow_length) + rng.range(
                 0, 5
             ),
             n,
             0,
             rng.one_of(
                 3000, 20000
             ),
             0.12,
             0.45 * (k % 4)
             ));
    end
    stop_and_check();
    expect_line(base + 3, 1'b1, 16'h0000, "frame 1 packet A");
    expect_line(base + 7, 1'b1, 16'h0000, "frame 1 packet B");
    expect_line(base + 12, 1'b1, 16'h0041, "frame 2 packet A ends with line 4");
    expect_line(base + 15, 1'b1, 16'h0040, "frame 2 packet B starts at its second member");
    expect_no_line(base + 22, "frame 3 packet A");
    expect_line(base + 23, 1'b1, 16'h0040, "frame 3 packet B from its last member");
    expect_line(base + 27, 1'b1, 16'h0000, "frame 4 packet A");
    expect_line(base + 31, 1'b1, 16'h0000, "frame 4 packet B");
    env.expect_that(env.model.lost_packets == 1 && env.model.gaps == 2,
                    "one packet lost, two gaps");
  endtask

  // 128-line frame of 64 I/Q lines and 8 packets of 8, block reset released at beat 400
  // of line 70; the block realigns from line 70's number
  task f2_reset_align();
    nbf_flow_cfg c = random_cfg(64, 8, 8);
    bit [15:0] base;
    int first;
    c.decim = 4;
    c.flow_start = rng.range(0, 20);
    c.flow_length = 64;
    design_fir(c, 0.7);
    align_line();
    base = next_no;
    c.origin = int'(base);
    start_frames(c);
    first = src_index();
    for (int k = 0; k < 256; k++) begin
      int beats = k == 70 ? 1500 : (k % 128 < 64 ? rng.range(
          50, 400
      ) : c.decim * (c.flow_start + c.flow_length) + rng.range(
          0, 7
      ));
      send(make_line(beats, take_no(), 0, 11000, 0.09, 0.3 * (k % 8)), rng.range(0, 10));
    end
    env.src.wait_beat(first + 70, 397);
    env.pulse_reset(env.now(), 4);
    env.write_cfg(c);
    wait_mid_line();
    env.commit(1);
    stop_and_check();
    expect_no_line(base + 70, "line 70 cut by the reset");
    expect_line(base + 71, 1'b1, 16'h0040, "line 71 is the last member of packet 0");
    for (int p = 72; p < 128; p++) begin
      nbf_flow_line_rec_t r;
      int found = find_output(base + 16'(p), r);
      if (p < 79)
        env.expect_that(found == 0, $sformatf("line %0d is a member that is not last", p));
      else if ((p - 64) % 8 == 7)
        env.expect_that(found == 1 && r.kind && r.flags == 0, $sformatf("line %0d ends a packet", p
                        ));
    end
    for (int p = 128; p < 192; p++)
      expect_line(base + 16'(p), 1'b0, 16'h0000, "I/Q line of frame 2");
  endtask

  // Decimation 2, the build's beams, a 512-depth window and a 3-tap wall filter. A
  // last member cut at 100 depths, a middle member cut, and a last member of 0 beats.
  task f3_short_member();
    nbf_flow_cfg c = random_cfg(1, 1, 4, 3);
    int cuts[3] = '{3, 1, 3};
    int cut_beats[3] = '{200, 200, 0};
    bit [15:0] ends[3];
    c.beams = max_beams();
    c.decim = 2;
    c.flow_start = 0;
    c.flow_length = 512;
    c.wall_coef = 'h1E1;
    design_fir(c, 0.8);
    align_line();
    c.origin = int'(next_no);
    start_frames(c);
    env.mon.ideal_on = 1'b1;
    foreach (cuts[round]) begin
      for (int p = 0; p < 5; p++) begin
        int beats = p == 0 ? 300 : (p - 1 == cuts[round] ? cut_beats[round] : 1100);
        nbf_flow_src_line l = make_line(beats, take_no(), 0, 14000, 0.1, 0.5 * p);
        if (p == 4) ends[round] = l.eol[15:0];
        send(l, 0);
      end
    end
    env.wait_drained(200_000);
    env.mon.ideal_on = 1'b0;
    check_hold("f3_short_member", 2);
    env.expect_that(env.mon.longest_hold <= 40, $sformatf(
                    "no long hold of the input (longest %0d)", env.mon.longest_hold));
    stop_and_check();
    foreach (ends[round]) begin
      nbf_flow_line_rec_t r;
      int depths = cut_beats[round] / 2;
      void'(find_output(ends[round], r));
      env.expect_that(r.kind && r.flags == 16'h0020 && r.count == 16'(depths * c.beams), $sformatf(
                      "packet %0d gives %0d depths with SHORT_MEMBER (count %0d flags %04h)",
                      round,
                      depths,
                      r.count,
                      r.flags
                      ));
    end
  endtask

  // Decimation 2, the build's beams, windows that end with the last flow member, and
  // the next frame's first I/Q line right behind it
  task f4_order();
    int next_lengths[8] = '{0, 1, 2, 3, 5, 8, 20, 100};
    for (int round = 0; round < 2; round++) begin
      nbf_flow_cfg c = random_cfg(1, 1, round == 0 ? 2 : 4, 1);
      c.beams = max_beams();
      c.decim = 2;
      c.flow_length = rng.range(20, 60);
      c.flow_start = rng.range(0, 30);
      design_fir(c, 0.8);
      if (round == 0) align_line();
      c.origin = int'(next_no);
      start_frames(c);
      env.mon.ideal_on = 1'b1;
      foreach (next_lengths[f]) begin
        for (int p = 0; p < c.frame_size(); p++) begin
          int beats = p == 0 ? next_lengths[f] : 2 * (c.flow_start + c.flow_length) - rng.range(
              0, 1
          );
          nbf_flow_src_line l = make_line(beats, take_no(), 0, 16000, 0.15, 0.4 * p);
          l.spacing = p == 0 ? 1 : 2;
          send(l, 0);
        end
      end
      env.wait_drained();
      env.mon.ideal_on = 1'b0;
      stop_and_check();
    end
    check_hold("f4_order", 2, 1'b0);
    env.expect_that(env.model.flow_lines == 16 && env.model.iq_lines == 16,
                    "16 flow and 16 I/Q lines");
  endtask

  // ENABLE cleared at beat 300 of an I/Q line, then decimation 4 and a new FIR bank
  // committed: the line ends with the old settings, the commit waits for idle. Then
  // ENABLE cleared inside a packet.
  task f5_disable_commit();
    nbf_flow_cfg a = random_cfg(4, 2, 4, 1);
    nbf_flow_cfg b;
    bit [31:0] v;
    int first, k;
    longint idle_read;
    nbf_flow_line_rec_t r;
    bit [15:0] cut_no;
    a.decim = 2;
    a.flow_start = rng.range(0, 20);
    a.flow_length = rng.range(100, 200);
    design_fir(a, 0.7);
    align_line();
    a.origin = int'(next_no);
    b = a.copy();
    b.decim = 4;
    design_fir(b, 0.9);
    start_frames(a);
    first = src_index();
    for (int n = 0; n < 4 * a.frame_size(); n++)
      send(make_line(1000, take_no(), 0, 9000, 0.1, 0.3 * n), rng.range(0, 6));

    env.src.wait_beat(first + 1, 300);
    cut_no = sent_no[first+1];
    env.ctrl(0);
    env.wait_cycles(4);
    env.apb.write(FlowRegDecimation, 32'(b.decim));
    for (int j = 0; j < 64; j++) env.apb.write(12'(FlowRegCoefBase + 4 * j), 32'(b.coef[j]));
    env.commit(0);
    env.apb.read_next(FlowRegStatus, v);
    env.expect_that(v[FlowStatusCommitPending] && !v[FlowStatusIdle],
                    "the commit waits while the line runs");
    env.apb.write(FlowRegDecimation, 32'd8);
    env.expect_that(env.apb.last_slverr, "shadow write refused while the commit waits");
    do begin
      env.apb.read(FlowRegStatus, v);
      idle_read = env.apb.last_access - 1;
      if (find_output(cut_no, r) == 1 && r.out_eol < 0)
        env.expect_that(!v[FlowStatusIdle], "STATUS.IDLE before the line left");
    end while (!v[FlowStatusIdle] && env.now() < idle_read + 20000);
    void'(find_output(cut_no, r));
    env.expect_that(r.out_eol >= 0 && idle_read >= r.out_eol + 2, $sformatf(
                    "STATUS.IDLE read in cycle %0d, the line's end-of-line beat left in cycle %0d",
                    idle_read,
                    r.out_eol
                    ));

    // IDLE needs 64 cycles from the block's take of the line's end-of-line beat, which
    // is at most 8 beats behind the handshake; the poll reads every 3 cycles
    env.expect_that(idle_read >= r.in_eol + 66 && idle_read <= r.in_eol + 64 + 16 + 12 + 3 + 20,
                    $sformatf(
                    "STATUS.IDLE first read in cycle %0d, end-of-line beat taken in cycle %0d",
                    idle_read,
                    r.in_eol
                    ));
    $display(
        "MEASURED f5_disable_commit idle %0d cycles after the input end-of-line beat, %0d after the output one",
        idle_read - r.in_eol, idle_read - r.out_eol);
    env.expect_that(r.count == 16'(((a.beams + 1) / 2) * 500), "the line ends with decimation 2");
    env.wait_cycles(700);
    env.read_all();

    // ENABLE again, then cleared at beat 300 of the second member of a packet
    wait_mid_line();
    env.ctrl(1);
    k = find_position(b, env.src.lines_sent + 2, b.iq_lines + 1);
    env.src.wait_beat(k, 300);
    env.ctrl(0);
    env.wait_status_idle(20000);
    env.wait_drained();
    stop_and_check();
    env.expect_that(env.model.lost_packets == 1, "the open packet is lost and counted");
    expect_no_line(sent_no[k] + 16'(b.ensemble - 2), "the lost packet's last member");
    env.expect_that(env.model.applied_commits == 2, "the commit applied once idle");
  endtask
endclass
