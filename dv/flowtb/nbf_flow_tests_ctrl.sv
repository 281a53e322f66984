// Control tests: commits, ENABLE changes, block resets, random initial state and registers
class nbf_flow_tests_ctrl extends nbf_flow_tests_stream;
  function new(nbf_flow_env env);
    super.new(env);
  endfunction

  virtual task run_more(string name, output bit found);
    found = 1'b1;
    case (name)
      "commits": commits();
      "illegal_commits": illegal_commits();
      "enable_toggle": enable_toggle();
      "reset_mid_line": reset_mid_line();
      "random_state": random_state();
      "regs_access": regs_access();
      "regs_irq_log": regs_irq_log();
      "regs_same_cycle": regs_same_cycle();
      "commit_over_gap": commit_over_gap();
      default: super.run_more(name, found);
    endcase
  endtask

  // A frame of long lines, so that control writes land well inside a line
  function nbf_flow_cfg slow_cfg(int iq_lines, int packets, int ensemble);
    nbf_flow_cfg c = random_cfg(iq_lines, packets, ensemble, 1);
    c.flow_start  = rng.range(0, 30);
    c.flow_length = rng.range(100, 200);
    return c;
  endfunction

  // After the alignment line, so that the next line is at position 0
  task align_at_zero(nbf_flow_cfg c);
    align_line();
    c.origin = int'(next_no);
  endtask

  task play_long(nbf_flow_cfg c, int count, int beats = 1200);
    for (int k = 0; k < count; k++) send(make_line(beats, take_no(), 0, 9000, 0.1, 0.3 * k), 4);
  endtask

  // A point at least lo beats into a line and margin beats before its end, so that a
  // control write cannot meet a line boundary inside the block
  task wait_mid_line(int lo = 60, int margin = 200);
    forever begin
      if (env.src.lines.size() > 0 && env.src.beats_sent >= lo &&
          env.src.lines[0].data.size() - env.src.beats_sent >= margin)
        return;
      @(env.src.taken);
    end
  endtask

  // Index of the next line the source will send
  function int src_index();
    return env.src.lines_sent + env.src.lines.size();
  endfunction

  // Commit while idle (read in the next cycle), while running (applies at the frame
  // start), shadow writes refused while pending, COMMIT and ENABLE in one write
  task commits();
    nbf_flow_cfg a = slow_cfg(2, 1, 3);
    nbf_flow_cfg b = slow_cfg(3, 1, 4);
    bit [31:0] v;
    int first;
    align_at_zero(a);
    env.wait_drained();
    env.wait_cycles(700);
    env.write_cfg(a);
    env.commit(0);
    env.apb.read_next(FlowRegStatus, v);
    env.expect_that(v[FlowStatusCommitPending], "COMMIT_PENDING in the cycle after an idle commit");
    env.apb.read_next(FlowRegStatus, v);
    env.expect_that(!v[FlowStatusCommitPending], "an idle commit applies at once");
    env.apb.read_next(FlowRegIrqStatus, v);
    env.expect_that(v[IrqCommitApplied], "COMMIT_APPLIED");
    env.apb.write(FlowRegIrqStatus, 32'h1FF);
    env.ctrl(1);

    // Running: commit in the middle of the second line of a frame
    first = src_index();
    play_long(a, 3 * a.frame_size());
    env.src.wait_beat(first + a.frame_size() + 1, 400);
    env.write_cfg(b);
    env.commit(1);
    env.apb.read_next(FlowRegStatus, v);
    env.expect_that(v[FlowStatusCommitPending], "a commit while running waits for the frame start");
    env.apb.write(FlowRegDecimation, 32'd8);
    env.expect_that(env.apb.last_slverr, "shadow write refused while a commit is pending");
    env.apb.write(12'(FlowRegCoefBase + 8), 32'h1234);
    env.expect_that(env.apb.last_slverr, "FIR bank write refused while a commit is pending");
    env.ctrl(1, 1);
    env.apb.read(FlowRegDecimation, v);
    env.expect_that(v == 32'(b.decim), "the shadow keeps the checked value");
    play_long(b, 2 * b.frame_size());
    stop_and_check();
    env.expect_that(env.model.applied_commits == 2, "two commits applied");

    // COMMIT and ENABLE in one write while idle
    a = slow_cfg(1, 1, 2);
    env.write_cfg(a);
    env.commit(1);
    play_long(a, 2 * a.frame_size(), 300);
    stop_and_check();
    env.expect_that(env.model.applied_commits == 3, "three commits applied");
  endtask

  // Every commit rule broken once; the old settings stay
  task illegal_commits();
    nbf_flow_cfg c = slow_cfg(2, 1, 4);
    int reject = 0;
    bit [31:0] v;
    typedef struct {
      bit [11:0] addr;
      bit [31:0] value;
    } bad_t;
    bad_t bad[$];
    bad_t x;
    align_line();
    start_frames(c);
    play_long(c, c.frame_size(), 300);
    env.settle();
    env.ctrl(0);
    env.wait_status_idle();
    x.addr  = FlowRegBeams;
    x.value = 3;
    bad.push_back(x);
    x.value = 0;
    bad.push_back(x);
    x.value = 8;
    bad.push_back(x);
    if (env.nbeam < 4) begin
      x.value = 4;
      bad.push_back(x);
    end
    x.addr  = FlowRegDecimation;
    x.value = 1;
    bad.push_back(x);
    x.value = 6;
    bad.push_back(x);
    x.value = 16;
    bad.push_back(x);
    x.addr  = FlowRegEnsemble;
    x.value = 1;
    bad.push_back(x);
    x.value = 17;
    bad.push_back(x);
    x.addr  = FlowRegWallTaps;
    x.value = 0;
    bad.push_back(x);
    x.addr  = FlowRegFlowLength;
    x.value = 0;
    bad.push_back(x);
    x.value = 513;
    bad.push_back(x);
    x.addr  = FlowRegRangeAvg;
    x.value = 3;
    bad.push_back(x);
    x.value = 0;
    bad.push_back(x);
    foreach (bad[i]) begin
      bit [31:0] old;
      env.apb.read(bad[i].addr, old);
      env.apb.write(bad[i].addr, bad[i].value);
      env.commit(0);
      env.apb.read_next(FlowRegStatus, v);
      env.expect_that(v[FlowStatusCommitError] && !v[FlowStatusCommitPending], $sformatf(
                      "commit with 0x%03h = %0d rejected", bad[i].addr, bad[i].value));
      env.apb.write(bad[i].addr, old);
      reject++;
    end

    // Rules between registers
    env.apb.write(FlowRegWallTaps, 3);
    env.apb.write(FlowRegEnsemble, 3);
    env.commit(0);
    reject++;
    env.apb.write(FlowRegEnsemble, 8);
    env.apb.write(FlowRegWallTaps, 2);
    env.apb.write(FlowRegWallCoef, 32'h0014);
    env.commit(0);
    reject++;
    env.apb.write(FlowRegWallTaps, 3);
    env.apb.write(FlowRegWallCoef, 32'h02F2);
    env.commit(0);
    reject++;
    env.apb.write(FlowRegWallCoef, 32'(c.wall_coef));
    env.apb.write(FlowRegWallTaps, 32'(c.wall_taps));
    env.apb.write(FlowRegEnsemble, 32'(c.ensemble));
    env.apb.write(FlowRegFlowStart, 8000);
    env.apb.write(FlowRegFlowLength, 193);
    env.commit(0);
    reject++;
    env.apb.write(FlowRegFlowStart, 32'(c.flow_start));
    env.apb.write(FlowRegFlowLength, 32'(c.flow_length));
    env.apb.write(FlowRegIqLines, 0);
    env.apb.write(FlowRegPackets, 0);
    env.commit(0);
    reject++;
    env.apb.write(FlowRegIqLines, 32'(c.iq_lines));
    env.apb.write(FlowRegPackets, 32'(c.packets));

    // The old settings still run, and a legal commit clears COMMIT_ERROR
    env.ctrl(1);
    play_long(c, c.frame_size(), 300);
    env.settle();
    env.read_all();
    env.expect_that(env.model.regs.counters[CntRejected] == 32'(reject), "every rejection counted");
    env.ctrl(0);
    env.wait_status_idle();
    env.apb.write(FlowRegEnsemble, 32'(c.ensemble + 1));
    env.commit(1);
    env.apb.read_next(FlowRegStatus, v);
    env.expect_that(!v[FlowStatusCommitError], "a legal commit clears COMMIT_ERROR");
    stop_and_check();
  endtask

  // ENABLE cleared inside an I/Q line and inside a packet, set inside a line, with and
  // without CHECK_NUMBERS
  task enable_toggle();
    nbf_flow_cfg c = slow_cfg(2, 2, 3);
    int first;
    align_at_zero(c);
    start_frames(c);
    first = src_index();
    play_long(c, 4 * c.frame_size(), 700);

    // Cleared in the middle of the first I/Q line of the second frame
    env.src.wait_beat(first + c.frame_size(), 300);
    env.ctrl(0);
    env.wait_status_idle(20000);

    // Set again in the middle of a line, which is then discarded
    env.src.wait_beat(first + c.frame_size() + 4, 250);
    env.ctrl(1);

    // Cleared in the middle of the second member of the next packet
    env.src.wait_beat(first + 2 * c.frame_size() + c.iq_lines + 1, 300);
    env.ctrl(0);
    env.wait_status_idle(20000);
    env.src.wait_beat(first + 3 * c.frame_size() + 1, 100);
    env.ctrl(1);
    env.wait_drained();

    // CHECK_NUMBERS clear: the source is between frames when ENABLE is set
    env.ctrl(0, 0, 0);
    env.wait_status_idle();
    env.ctrl(1, 0, 0);
    play_long(c, c.frame_size() + 2, 400);
    stop_and_check();
    env.expect_that(env.model.lost_packets == 1, "the packet open at the clear is lost");
    env.expect_that(env.model.discarded >= 3, "lines discarded while disabled");
  endtask

  // Block reset in the middle of a line; an access waits over the release and the next
  // one starts in the first cycle out of reset
  task reset_mid_line();
    nbf_flow_cfg c = slow_cfg(3, 2, 4);
    int first;
    bit [31:0] v;
    longint release_at;
    align_at_zero(c);
    start_frames(c);
    first = src_index();
    play_long(c, 3 * c.frame_size(), 1500);
    env.src.wait_beat(first + c.iq_lines + 1, 300);
    release_at = env.now() + 4;
    fork
      env.pulse_reset(env.now(), 4);
      env.apb.write(FlowRegIrqEnable, 32'h0FF, 4'hF, release_at);
    join
    env.expect_that(env.apb.waits_seen > 0, "the access over the release waits");
    env.expect_that(env.apb.last_access == release_at + 3, $sformatf(
                    "the access over the release completes in cycle %0d, rst_ni rose in cycle %0d",
                    env.apb.last_access,
                    release_at
                    ));
    env.apb.read_next(FlowRegIrqEnable, v);
    env.expect_that(v == 32'h0FF, "the write held over the release took effect");
    env.write_cfg(c);
    wait_mid_line();
    env.commit(1);

    // A second reset inside an I/Q line, read with its setup phase in the first cycle out
    env.src.wait_beat(first + c.frame_size() + 1, 500);
    release_at = env.now() + 3;
    fork
      env.pulse_reset(env.now(), 3);
      env.apb.read(FlowRegStatus, v, release_at + 3);
    join
    env.expect_that(
        env.apb.waits_seen == 0 && env.apb.last_access == release_at + 4, $sformatf(
        "read set up in the first cycle out of reset completes in cycle %0d", env.apb.last_access));
    env.write_cfg(c);
    wait_mid_line();
    env.commit(1);
    env.wait_drained();
    stop_and_check();
    env.expect_that(env.model.discarded == 3,
                    "the alignment line and the two lines cut by resets discarded");
  endtask

  // Random register and memory contents out of reset, a reset under an output stall
  task random_state();
    nbf_flow_cfg c = slow_cfg(2, 2, 5);
    int first;
    env.wait_cycles(700);
    env.read_all();
    align_at_zero(c);
    start_frames(c);
    first = src_index();
    play_long(c, 3 * c.frame_size(), 900);
    env.src.wait_beat(first + c.frame_size() + 2, 200);
    env.sink.stall(env.now(), 400);
    env.wait_cycles(300);
    env.pulse_reset(env.now(), 3);
    env.wait_cycles(5);
    env.wait_cycles(700);
    env.read_all();
    env.write_cfg(c);
    wait_mid_line();
    env.commit(1);
    env.wait_drained();
    stop_and_check();
  endtask

  // Reset values, unmapped and read-only addresses, byte lanes, address bits 1:0
  task regs_access();
    bit [31:0] v;
    int unmapped[10] = '{'h048, 'h04C, 'h058, 'h05C, 'h070, 'h07C, 'h0B0, 'h0FC, 'h200, 'hFFC};
    int readonly[12] = '{
        'h000,
        'h004,
        'h00C,
        'h060,
        'h064,
        'h068,
        'h06C,
        'h080,
        'h084,
        'h088,
        'h090,
        'h0AC
    };
    env.need_lines = 1'b0;
    env.wait_cycles(700);
    env.read_all();
    for (int k = 0; k < 64; k += 9) env.apb.read(12'(FlowRegCoefBase + 4 * k), v);
    foreach (unmapped[i]) begin
      env.apb.read(12'(unmapped[i]), v);
      env.apb.write(12'(unmapped[i]), 32'hFFFF_FFFF);
    end
    foreach (readonly[i]) env.apb.write(12'(readonly[i]), 32'hFFFF_FFFF);
    env.read_all();

    // Byte lanes and address bits 1:0
    env.apb.write(FlowRegDemodFreq, 32'hA5A5_A5A5, 4'b0101);
    env.apb.read(FlowRegDemodFreq, v);
    env.apb.write(FlowRegDemodFreq + 1, 32'h1234_5678, 4'b0010);
    env.apb.read(FlowRegDemodFreq + 3, v);
    env.apb.write(FlowRegFrameOrigin + 2, 32'hFFFF_BEEF, 4'b1100);
    env.apb.read(FlowRegFrameOrigin, v);
    env.apb.write(12'(FlowRegCoefBase + 4 * 63), 32'hCAFE_F00D, 4'b0001);
    env.apb.read(12'(FlowRegCoefBase + 4 * 63), v);
    env.apb.write(FlowRegIrqEnable, 32'hFFFF_FFFF, 4'b0010);
    env.apb.read(FlowRegIrqEnable, v);
    env.apb.write(FlowRegIrqEnable, 32'hFFFF_FFFF, 4'b0001);
    env.apb.read(FlowRegIrqEnable, v);
    env.apb.write(FlowRegCtrl, 32'h0000_0001, 4'b1110);
    env.apb.read(FlowRegCtrl, v);
    env.apb.write(FlowRegCtrl, 32'h0000_0000, 4'b0000);
    env.apb.read(FlowRegCtrl, v);
    env.apb.write(FlowRegCtrl, 32'h0000_0002, 4'b1110);
    env.apb.read(FlowRegStatus, v);
    env.apb.write(FlowRegBeams, 32'hFFFF_FFFB);
    env.apb.read(FlowRegBeams, v);
    env.apb.write(FlowRegWallCoef, 32'hFFFF_FFFF);
    env.apb.read(FlowRegWallCoef, v);
    env.apb.write(FlowRegFlowLength, 32'hFFFF_FFFF);
    env.apb.read(FlowRegFlowLength, v);
    env.apb.read(FlowRegCounterClear, v);
    env.apb.write(FlowRegCounterClear, 32'h3, 4'b1110);
    env.wait_cycles(700);
    env.read_all();
  endtask

  // Every interrupt source, write-one-to-clear, irq_o, the log past its 8 entries and
  // the counter and log clears
  task regs_irq_log();
    nbf_flow_cfg c = slow_cfg(2, 1, 3);
    bit [31:0] v;
    int count;
    align_line();
    env.apb.write(FlowRegIrqEnable, 32'h1FF);
    c.origin = int'(next_no);
    start_frames(c);
    count = 4 * c.frame_size();

    // Damaged lines, a gap that loses a packet, then clean lines
    for (int k = 0; k < count; k++) begin
      bit [15:0] up = k < 12 ? 16'(1 << (k % 16)) : 16'd0;
      int missing = k == 12 ? 2 : 0;
      send(make_line(rng.range(20, 400), take_no(missing), up, 9000, 0.1, 0.3 * k), 2);
    end
    env.settle();
    env.read_all();
    for (int b = 0; b < 9; b++) begin
      env.apb.write(FlowRegIrqStatus, 32'(1 << b));
      env.apb.read(FlowRegIrqStatus, v);
    end
    env.wait_cycles(700);
    env.read_all();
    env.drain_log(4);
    env.apb.write(FlowRegCounterClear, 32'h1);
    env.read_all();
    env.drain_log(12);
    env.read_all();

    // Log clear with entries held
    for (int k = 0; k < 3; k++) send(make_line(30, take_no(), 16'h8000, 9000, 0.1, 0.0), 2);
    env.settle();
    env.apb.write(FlowRegCounterClear, 32'h2);
    env.read_all();
    env.apb.write(FlowRegIrqEnable, 32'h000);
    env.wait_cycles(700);
    env.read_all();
    stop_and_check();
    env.expect_that(env.model.regs.total_events.exists(EvLostPacket), "a packet lost");
    env.expect_that(env.model.regs.total_events.exists(EvGap), "a gap found");
  endtask

  // An I/Q line whose end-of-line beat is held at the output until cycle r, so
  // that it is taken in r and acts in r + 1
  task held_line(nbf_flow_cfg c, bit [15:0] up, longint d, bit [11:0] addr, bit write,
                 bit [31:0] data);
    int beats = rng.range(10, 60);
    longint r;
    bit [31:0] v;
    longint deadline;
    env.wait_drained();
    env.sink.hold_before = env.mon.out_beats + ((c.beams + 1) / 2) * ((beats + c.decim - 1) / c.decim);
    send(make_line(beats, take_no(), up, 9000, 0.1, 0.0), 0);
    deadline = env.now() + 20000;
    while (!env.sink.waiting && env.now() < deadline) @(env.mon.stepped);
    env.expect_that(env.sink.waiting, "end-of-line beat held at the output");
    r = env.now() + 8;
    env.sink.release_at = r;
    if (write) env.apb.write(addr, data, 4'hF, r + d);
    else env.apb.read(addr, v, r + d);
    $display("SAME_CYCLE 0x%03h %s, access phase %0d cycles after the event cycle", addr,
             write ? "write" : "read", d);
    env.wait_drained();
    env.wait_cycles(4);
  endtask

  // Counter clear, interrupt clear, log clear and a pop of a full log with their
  // access phase from two cycles before to three cycles after an output line's event
  task regs_same_cycle();
    nbf_flow_cfg c = random_cfg(4, 0);
    bit [31:0] v;
    c.decim = 2;
    align_line();
    start_frames(c);
    env.apb.write(FlowRegIrqEnable, 32'h003);
    for (int d = -2; d <= 3; d++) begin
      // Counter clear: the counter steps after the clear in the same cycle
      held_line(c, 0, d, FlowRegCounterClear, 1'b1, 32'h1);
      env.read_counters();
      if (d == 0)
        env.expect_that(env.model.regs.counters[CntIqLines] == 1,
                        "counter at 1 after a same-cycle clear");

      // Interrupt clear: the event wins
      held_line(c, 0, d, FlowRegIrqStatus, 1'b1, 32'h1);
      env.apb.read(FlowRegIrqStatus, v);
      if (d == 0) env.expect_that(env.model.regs.irq_status[IrqLineDone], "LINE_DONE stays set");

      // Log clear: only the new entry stays
      for (int k = 0; k < 3; k++) held_line(c, 16'h0100, 0, FlowRegStatus, 1'b0, 0);
      held_line(c, 16'h0200, d, FlowRegCounterClear, 1'b1, 32'h2);
      env.apb.read(FlowRegErrLogStatus, v);
      env.apb.read(FlowRegErrLogHead, v);
      if (d == 0)
        env.expect_that(env.model.regs.log.size() == 1,
                        "just the new entry after a same-cycle log clear");

      // Pop of a full log: the pop goes first and the entry is kept
      env.apb.write(FlowRegCounterClear, 32'h2);
      for (int k = 0; k < 8; k++) held_line(c, 16'(1 << k), 0, FlowRegStatus, 1'b0, 0);
      held_line(c, 16'h4000, d, FlowRegErrLogPop, 1'b0, 0);
      env.apb.read(FlowRegErrLogStatus, v);
      if (d == 0)
        env.expect_that(env.model.regs.log.size() == 8 && !env.model.regs.overflow,
                        "a full log takes the entry after a same-cycle pop");
      env.drain_log(10);
      env.apb.write(FlowRegCounterClear, 32'h2);
    end
    stop_and_check();
  endtask

  // A commit pending while a line gap moves the position over position 0: the commit
  // waits for the next line that begins at position 0
  task commit_over_gap();
    nbf_flow_cfg a = slow_cfg(3, 1, 3);
    nbf_flow_cfg b;
    int first;
    align_at_zero(a);
    b = a.copy();
    b.decim = a.decim == 2 ? 4 : 2;
    design_fir(b, 0.6);
    start_frames(a);
    first = src_index();
    for (int k = 0; k < 3 * a.frame_size(); k++) begin
      // Frame 1 loses its last line and the first line of frame 2
      bit [15:0] n = take_no();
      if (k == a.frame_size() - 1 || k == a.frame_size()) continue;
      send(make_line(600, n, 0, 9000, 0.1, 0.3 * k), 4);
    end
    env.src.wait_beat(first + 1, 200);
    env.write_cfg(b);
    env.commit(1);
    stop_and_check();
    env.expect_that(env.model.applied_commits == 2,
                    "the commit applied at the frame after the gap");
  endtask
endclass
