// Testbench environment: components, reset, register helpers and the end of a test
class nbf_tx_env;
  virtual nbf_tx_if vif;
  string test;
  int seed;
  int nch;
  nbf_tx_rng rng;
  nbf_tx_axi_mem mem;
  nbf_tx_apb_driver apb;
  nbf_tx_pin_driver pins;
  nbf_tx_model model;
  nbf_tx_scoreboard sb;
  nbf_tx_monitor mon;

  longint limit_cycles = 1_500_000;
  int hangs;
  bit finished;
  bit need_driven = 1;
  bit need_records = 1;
  bit need_reads = 1;
  bit verbose;

  function new(virtual nbf_tx_if vif, string test, int seed, int nch);
    nbf_tx_rng mem_rng;
    this.vif = vif;
    this.test = test;
    this.seed = seed;
    this.nch = nch;
    rng = new(longint'(seed));
    mem_rng = new(longint'(seed) + 17);
    mem = new(vif, mem_rng);
    apb = new(vif);
    pins = new(vif, 1'(rng.range(0, 1)));
    model = new(nch, mem);
    sb = new(nch, model);
    mon = new(vif, model, sb);
  endfunction

  // The reset falls after time 0 so that every asynchronous reset sees an edge
  task start();
    vif.rst_n = 1'b1;
    #1;
    vif.rst_n = 1'b0;
    fork
      mon.run();
      mem.run();
      pins.run();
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
        nbf_tx_log::error($sformatf("hang: test still running after %0d cycles", limit_cycles));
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

  // Settings and descriptors
  function void place(nbf_tx_frame f);
    foreach (f.descs[k]) begin
      f.descs[k].encode();
      mem.load(f.addr(k), f.descs[k].words);
    end
  endfunction

  task write_settings(nbf_tx_frame f);
    apb.write(TxRegFrameBase, f.base);
    apb.write(TxRegFrameStride, f.stride);
    apb.write(TxRegFrameEvents, 32'(f.events));
    apb.write(TxRegFrameRepeat, 32'(f.repeats));
    apb.write(TxRegT0Offset, 32'(f.t0_offset));
    apb.write(TxRegDeadTime, 32'(f.dead_time));
    apb.write(TxRegMaxOn, 32'(f.max_on));
    apb.write(TxRegAbortClamp, 32'(f.abort_clamp));
    apb.write(TxRegFallback, 32'(f.fallback));
    apb.write(TxRegSyncTimeout, 32'(f.sync_timeout));
    apb.write(TxRegRxTrigDefault, 32'(f.rx_trig_default));
  endtask

  function bit [31:0] ctrl_word(bit enable, bit commit, bit stop, bit abort_now, bit external,
                                bit align);
    bit [31:0] w = 0;
    w[TxCtrlEnable] = enable;
    w[TxCtrlCommit] = commit;
    w[TxCtrlStop] = stop;
    w[TxCtrlAbort] = abort_now;
    w[TxCtrlExternal] = external;
    w[TxCtrlAlign] = align;
    return w;
  endfunction

  task commit(nbf_tx_frame f, longint at = 0);
    apb.write(TxRegCtrl, ctrl_word(1, 1, 0, 0, f.external, f.align), 4'hF, at);
  endtask

  task stop(longint at = 0);
    apb.write(TxRegCtrl, ctrl_word(model.regs.enable, 0, 1, 0, model.regs.external,
                                   model.regs.align), 4'hF, at);
  endtask

  task abort_frame(longint at = 0);
    apb.write(TxRegCtrl, ctrl_word(model.regs.enable, 0, 0, 1, model.regs.external,
                                   model.regs.align), 4'hF, at);
  endtask

  task run_frame(nbf_tx_frame f);
    place(f);
    write_settings(f);
    commit(f);
  endtask

  // Waiting on the model
  task wait_slots(int n, longint timeout = 1_000_000);
    longint deadline = mon.now + timeout;
    while (model.slots.size() < n && mon.now < deadline) @(mon.stepped);
    if (model.slots.size() < n)
      nbf_tx_log::error($sformatf("model: %0d slots after %0d cycles, waited for %0d",
                                  model.slots.size(), timeout, n));
  endtask

  // Cycle in which frame n (counted from reset) started
  task wait_frame_start(int n, output longint at);
    while (model.frame_starts.size() <= n) @(mon.stepped);
    at = model.frame_starts[n];
  endtask

  function bit quiet();
    return !model.running && !model.array.busy(mon.now) && model.trigs.size() == 0 &&
        !model.ar_pending && !model.burst_out && model.aborts.size() == 0;
  endfunction

  task wait_quiet(longint timeout = 2_000_000);
    longint deadline = mon.now + timeout;
    while (!quiet() && mon.now < deadline) @(mon.stepped);
    if (!quiet()) nbf_tx_log::error($sformatf("model still busy after %0d cycles", timeout));
    wait_cycles(8);
  endtask

  // Every readable register, compared by the scoreboard
  task read_all();
    bit [31:0] v;
    for (int a = 0; a <= 'h0B8; a += 4) begin
      int k = nbf_tx_regs_model::kind(12'(a));
      if (k == 1 || k == 2 || k == 3) begin
        if (a != TxRegErrLogPop) apb.read(12'(a), v);
      end
    end
  endtask

  // Pops the error log deadline it reads empty, at most limit entries
  task drain_log(int limit = 20);
    bit [31:0] v;
    for (int j = 0; j < limit; j++) begin
      apb.read(TxRegErrLogHead, v);
      apb.read(TxRegErrLogPop, v);
      if (!v[31]) break;
    end
  endtask

  task read_counters();
    bit [31:0] v;
    for (int j = 0; j < TxNumCounters; j++) apb.read(12'(TxRegCntBase + 4 * j), v);
  endtask

  function void expect_that(bit ok, string what);
    if (!ok) nbf_tx_log::error($sformatf("expectation failed: %s", what));
  endfunction

  function void summary();
    nbf_tx_model m = model;
    nbf_tx_log::info($sformatf(
                     "model: %0d frames, %0d slots, %0d fired, %0d records, %0d NOT_READY, %0d CRC, %0d AXI, %0d FORMAT, %0d INHIBITED, %0d BUSY, %0d SYNC_MISSING, %0d ABORTED, %0d early syncs",
                     m.frame_starts.size(), m.slots.size(), m.count_fired(), m.records.size(),
                     m.count_flag(0), m.count_flag(1), m.count_flag(2), m.count_flag(3),
                     m.count_flag(4), m.count_flag(5), m.count_flag(6), m.count_flag(7),
                     m.early_syncs.size()));
    nbf_tx_log::info($sformatf("axi: %0d bursts, %0d beats, %0d drained, %0d stray beats",
                               mem.bursts, mem.beats_sent, m.drained_bursts, m.stray_beats));
    sb.summary();
  endfunction

  task finish();
    if (finished) return;
    finished = 1'b1;
    summary();
    if (sb.cycles == 0) nbf_tx_log::error("nothing compared");
    if (need_driven && sb.driven_cycles == 0) nbf_tx_log::error("no driven element compared");
    if (need_records && model.records.size() == 0) nbf_tx_log::error("no slot record compared");
    if (need_reads && sb.reads == 0) nbf_tx_log::error("no register read compared");
    if (nbf_tx_log::errors == 0) begin
      $display("TEST PASSED %s seed %0d", test, seed);
      $finish;
    end else begin
      $display("TEST FAILED %s seed %0d errors %0d", test, seed, nbf_tx_log::errors);
      $fatal(1, "test failed");
    end
  endtask
endclass
