// Testbench environment: components, reset, register helpers and the end of a test
class nbf_flow_env;
  virtual nbf_flow_if vif;
  string test;
  int seed;
  int nbeam;
  nbf_flow_rng rng;
  nbf_flow_apb_driver apb;
  nbf_flow_source src;
  nbf_flow_sink sink;
  nbf_flow_model model;
  nbf_flow_scoreboard sb;
  nbf_flow_monitor mon;

  longint limit_cycles = 3_000_000;
  int hangs;
  bit finished;
  bit need_lines = 1;
  bit need_reads = 1;
  bit verbose;

  function new(virtual nbf_flow_if vif, string test, int seed, int nbeam);
    nbf_flow_rng src_rng, sink_rng;
    this.vif = vif;
    this.test = test;
    this.seed = seed;
    this.nbeam = nbeam;
    rng = new(longint'(seed));
    src_rng = new(longint'(seed) + 101);
    sink_rng = new(longint'(seed) + 202);
    apb = new(vif);
    src = new(vif, src_rng);
    sink = new(vif, sink_rng);
    model = new(nbeam);
    sb = new(model);
    mon = new(vif, model, sb);
    void'($value$plusargs("LIMIT=%d", limit_cycles));
  endfunction

  // The reset falls after time 0 so that every asynchronous reset sees an edge
  task start();
    vif.rst_n = 1'b1;
    #1;
    vif.rst_n = 1'b0;
    fork
      mon.run();
      src.run();
      sink.run();
      hang_watch();
      apb.idle();
    join_none
    repeat (5) @(vif.mon);
    #1;
    vif.rst_n = 1'b1;
    wait_cycles(4);
  endtask

  task hang_watch();
    forever begin
      @(mon.stepped);
      if (mon.now > limit_cycles) begin
        hangs++;
        nbf_flow_log::error($sformatf("hang: test still running after %0d cycles", limit_cycles));
        finish();
      end
    end
  endtask

  function longint now();
    return mon.now;
  endfunction

  // Waits end just after the model has stepped cycle c - 1, so a driver can still act in cycle c
  task wait_until(longint c);
    while (mon.now < c) @(mon.stepped);
  endtask

  task wait_cycles(int n);
    wait_until(mon.now + n);
  endtask

  // rst_ni low from cycle at for the given number of cycles
  task pulse_reset(longint at, int cycles);
    wait_until(at);
    #1;
    vif.rst_n = 1'b0;
    wait_until(at + cycles);
    #1;
    vif.rst_n = 1'b1;
  endtask

  // Registers
  task write_cfg(nbf_flow_cfg c, bit coef = 1);
    apb.write(FlowRegBeams, 32'(c.beams));
    apb.write(FlowRegDecimation, 32'(c.decim));
    apb.write(FlowRegDemodFreq, 32'(c.demod));
    apb.write(FlowRegIqLines, 32'(c.iq_lines));
    apb.write(FlowRegPackets, 32'(c.packets));
    apb.write(FlowRegEnsemble, 32'(c.ensemble));
    apb.write(FlowRegWallTaps, 32'(c.wall_taps));
    apb.write(FlowRegWallCoef, 32'(c.wall_coef));
    apb.write(FlowRegFlowStart, 32'(c.flow_start));
    apb.write(FlowRegFlowLength, 32'(c.flow_length));
    apb.write(FlowRegRangeAvg, 32'(c.range_avg));
    apb.write(FlowRegFlowThreshold, 32'(c.threshold));
    apb.write(FlowRegInvalidMask, 32'(c.invalid_mask));
    apb.write(FlowRegFrameOrigin, 32'(c.origin));
    if (coef) for (int k = 0; k < 64; k++) apb.write(12'(FlowRegCoefBase + 4 * k), 32'(c.coef[k]));
  endtask

  function bit [31:0] ctrl_word(bit enable, bit commit, bit check);
    return {29'd0, check, commit, enable};
  endfunction

  task ctrl(bit enable, bit commit = 0, bit check = 1, longint setup_at = 0);
    apb.write(FlowRegCtrl, ctrl_word(enable, commit, check), 4'hF, setup_at);
  endtask

  task commit(bit enable = 1, bit check = 1);
    ctrl(enable, 1, check);
  endtask

  // Settings, commit while idle, then ENABLE
  task configure(nbf_flow_cfg c, bit check = 1);
    write_cfg(c);
    commit(0, check);
    ctrl(1, 0, check);
  endtask

  task read(bit [11:0] addr, output bit [31:0] v);
    apb.read(addr, v);
  endtask

  task read_all();
    bit [31:0] v;
    for (int a = 0; a <= 'h0AC; a += 4) begin
      if (nbf_flow_regs_model::kind(12'(a)) != 0 && a != 'h084) apb.read(12'(a), v);
    end
  endtask

  // Random reads in the background every period cycles or so, ERRLOG_POP now and then
  bit reading;

  task reader(int period = 150);
    bit [31:0] v;
    reading = 1'b1;
    while (reading && !finished) begin
      int a;
      wait_cycles(rng.range(1, 2 * period));
      if (!reading) break;
      do
      a = 4 * rng.range(0, 'h0AC / 4);
      while (nbf_flow_regs_model::kind(
          12'(a)
      ) == 0 || (a == 'h084 && !rng.chance(
          10
      )));
      apb.read(12'(a), v);
    end
  endtask

  task read_counters();
    bit [31:0] v;
    for (int i = 0; i < FlowNumCounters; i++) apb.read(12'(FlowRegCntBase + 4 * i), v);
  endtask

  task drain_log(int limit = 12);
    bit [31:0] v;
    for (int j = 0; j < limit; j++) begin
      apb.read(FlowRegErrLogHead, v);
      apb.read(FlowRegErrLogPop, v);
      if (!v[31]) break;
    end
  endtask

  // Source empty and every expected beat seen; a time-out is a hang
  task wait_drained(longint timeout = 400_000);
    longint deadline = mon.now + timeout;
    while ((src.busy() || model.expected.size() > 0 || sb.seen.size() > 0) && mon.now < deadline)
      @(mon.stepped);
    if (src.busy() || model.expected.size() > 0) begin
      hangs++;
      nbf_flow_log::error($sformatf(
                          "hang: after %0d cycles %0d source lines left, %0d expected beats not seen",
                          timeout,
                          src.lines.size(),
                          model.expected.size()
                          ));
    end
  endtask

  // Drained and then settled, so that every register is compared exactly
  task settle(longint timeout = 400_000);
    wait_drained(timeout);
    wait_cycles(620);
  endtask

  task wait_status_idle(int timeout = 5000);
    bit [31:0] v;
    longint deadline = mon.now + timeout;
    do apb.read(FlowRegStatus, v); while (!v[FlowStatusIdle] && mon.now < deadline);
    if (!v[FlowStatusIdle])
      nbf_flow_log::error($sformatf("STATUS.IDLE not set within %0d cycles", timeout));
  endtask

  function void expect_that(bit ok, string what);
    if (!ok) nbf_flow_log::error($sformatf("expectation failed: %s", what));
  endfunction

  function void summary();
    nbf_flow_model m = model;
    nbf_flow_log::info($sformatf(
                       "model: %0d input lines, %0d processed, %0d discarded, %0d gaps, %0d I/Q lines, %0d flow lines, %0d lost packets, %0d commits applied",
                       m.input_lines,
                       m.processed,
                       m.discarded,
                       m.gaps,
                       m.iq_lines,
                       m.flow_lines,
                       m.lost_packets,
                       m.applied_commits
                       ));
    nbf_flow_log::info($sformatf(
                       "streams: %0d input beats, %0d output beats, input held %0d cycles (%0d with the output ready, longest %0d, ideal %0d), %0d output stall cycles",
                       mon.in_beats,
                       mon.out_beats,
                       mon.hold_cycles,
                       mon.hold_cycles_ready,
                       mon.longest_hold,
                       mon.ideal_hold,
                       sink.stall_cycles
                       ));
    sb.summary();
  endfunction

  task finish();
    if (finished) return;
    finished = 1'b1;
    sb.final_check();
    summary();
    if (sb.compared == 0 && need_lines) nbf_flow_log::error("no output beat compared");
    if (sb.lines_done == 0 && need_lines) nbf_flow_log::error("no output line compared");
    if (sb.reads == 0 && need_reads) nbf_flow_log::error("no register read compared");
    if (nbf_flow_log::errors == 0) begin
      $display("TEST PASSED %s seed %0d", test, seed);
      $finish;
    end else begin
      $display("TEST FAILED %s seed %0d errors %0d", test, seed, nbf_flow_log::errors);
      $fatal(1, "test failed");
    end
  endtask
endclass
