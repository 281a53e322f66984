// Reset in mid-traffic and fault campaign tests
class nbf_tests_reset extends nbf_tests_regs;
  nbf_scoreboard scratch;
  bit first_cycle_checked;
  bit idle_stop;
  int stale_beats;
  int early_reads;
  int last_waits;

  function new(nbf_env env);
    super.new(env);
  endfunction

  virtual task run_extra(string name, output bit found);
    found = 1'b1;
    case (name)
      "reset_midline": reset_midline();
      "reset_midburst": reset_midburst();
      "reset_midstream": reset_midstream();
      "reset_first_cycle": reset_first_cycle();
      default: super.run_extra(name, found);
    endcase
  endtask

  // Traffic before the reset
  // Beats before the reset go to a scoreboard of their own that takes any line, because the
  // planned lines of the restart must see only what the block sends after the reset.
  function void open_scratch(int count, int length);
    scratch = new();
    for (int k = 0; k < count; k++) begin
      nbf_line ln = new();
      ln.line_no = k;
      ln.valid = 1'b1;
      ln.len_eff = length;
      ln.dont_care = '1;
      ln.deadline = 1_000_000_000;
      scratch.lines.push_back(ln);
    end
    env.sink.sb = scratch;
  endfunction

  task setup_before(nbf_frame f, int tables, int segs);
    for (int k = 0; k < tables; k++) f.tables.push_back(random_table(f, segs));
    setup(f, 16);
    open_scratch(64, f.length);
  endtask

  // One-cycle trigger pulse. The pin is set and cleared between edges because the trigger
  // driver owns the clocking-block drive, and the simulator skips its repeated drives of
  // zero, so they never clear a level written outside the clocking block.
  task pulse_trigger();
    @(env.trig.vif.cb);
    #3;
    env.trig.vif.trig = 1'b1;
    @(env.trig.vif.cb);
    #3;
    env.trig.vif.trig = 1'b0;
  endtask

  task wait_cycles(int cycles);
    repeat (cycles) @(env.ctl.cb);
  endtask

  task wait_data_beats(int count, int limit);
    int seen = 0;
    int cycles = 0;
    while (seen < count && cycles < limit) begin
      @(env.sink.vif.cb);
      cycles++;
      if (env.sink.vif.cb.tvalid === 1'b1 && env.sink.vif.cb.tlast !== 1'b1) seen++;
    end
    if (seen < count)
      nbf_log::error($sformatf("only %0d data beats within %0d cycles before the reset", seen, limit
                     ));
  endtask

  task wait_end_of_line(int limit);
    int cycles = 0;
    do begin
      @(env.sink.vif.cb);
      cycles++;
    end while (!(env.sink.vif.cb.tvalid === 1'b1 && env.sink.vif.cb.tlast === 1'b1) &&
               cycles < limit);
    if (cycles >= limit) nbf_log::error("no end-of-line beat before the reset");
  endtask

  // Reset and its checks
  function void check_quiet(string when);
    if (env.mem.vif.arvalid !== 1'b0) nbf_log::error($sformatf("arvalid not low %s", when));
    if (env.mem.vif.rready !== 1'b0) nbf_log::error($sformatf("rready not low %s", when));
    if (env.sink.vif.tvalid !== 1'b0) nbf_log::error($sformatf("tvalid not low %s", when));
    if (env.apb.vif.pready !== 1'b0) nbf_log::error($sformatf("pready not low %s", when));
    if (env.apb.vif.irq !== 1'b0) nbf_log::error($sformatf("irq not low %s", when));
  endfunction

  // The internal reset takes hold on the third edge after the fall of rst_ni and ends on
  // the third edge after its rise, which the control interface models with its own three
  // flops (the synchronizer and the retiming flop of the units). Outputs are checked in the
  // middle of every cycle from the one the internal reset takes hold in until it ends.
  task apply_reset(int cycles);
    int edges = 0;
    @(posedge env.ctl.clk);
    #1;
    env.ctl.rst_n = 1'b0;
    for (int k = 0; k < cycles; k++) begin
      @(negedge env.ctl.clk);
      if ((env.ctl.block_rst_n === 1'b0) != (k >= 3))
        nbf_log::error($sformatf("internal reset model %s in cycle %0d after the fall of rst_ni",
                                 k >= 3 ? "not in reset" : "in reset", k));
      if (k >= 3) check_quiet($sformatf("in cycle %0d with rst_ni low", k));
    end
    @(posedge env.ctl.clk);
    #1;
    env.ctl.rst_n = 1'b1;
    forever begin
      @(negedge env.ctl.clk);
      if (env.ctl.block_rst_n === 1'b1) break;
      edges++;
      check_quiet($sformatf("%0d edges after the release of rst_ni", edges));
    end
    if (edges != 3)
      nbf_log::error($sformatf("internal reset model ended after %0d edges, expected 3", edges));
    env.enabled = 1'b0;
  endtask

  // APB read whose access phase starts during the reset and must end in the first cycle
  // after it. The drives wait on the APB clocking block, as every other drive of the bus does.
  task held_read(bit [11:0] addr, output bit [31:0] data, output bit slverr);
    int waits = 0;
    env.apb.bus.get();
    @(env.apb.vif.cb);
    env.apb.vif.cb.psel <= 1'b1;
    env.apb.vif.cb.penable <= 1'b0;
    env.apb.vif.cb.pwrite <= 1'b0;
    env.apb.vif.cb.paddr <= addr;
    env.apb.vif.cb.pwdata <= '0;
    env.apb.vif.cb.pstrb <= '0;
    @(env.apb.vif.cb);
    env.apb.vif.cb.penable <= 1'b1;
    do begin
      @(env.apb.vif.cb);
      waits++;
    end while (env.apb.vif.cb.pready !== 1'b1 && waits < 200);
    data   = env.apb.vif.cb.prdata;
    slverr = env.apb.vif.cb.pslverr;
    env.apb.vif.cb.psel <= 1'b0;
    env.apb.vif.cb.penable <= 1'b0;
    env.apb.bus.put();
    last_waits = waits;
    if (waits >= 200)
      nbf_log::error($sformatf("apb: 0x%03h never completed after the reset", addr));
  endtask

  // Further cycles until pready rises, for the log
  task late_ready(string what, int cycles = 0);
    while (env.apb.vif.pready !== 1'b1 && cycles < 64) begin
      @(negedge env.ctl.clk);
      cycles++;
    end
    nbf_log::error($sformatf(
                   "apb: pready low for the %s in the first cycle after reset, high %0d cycles later",
                   what,
                   cycles
                   ));
  endtask

  task check_first_cycle_read(bit [11:0] addr, bit [31:0] expected);
    @(negedge env.ctl.clk);
    first_cycle_checked = 1'b1;
    if (env.apb.vif.psel !== 1'b1 || env.apb.vif.penable !== 1'b1)
      nbf_log::error("apb: held access not in its access phase in the first cycle after reset");
    else if (env.apb.vif.pready !== 1'b1) late_ready("held read");
    else if (env.mem.vif.rready !== 1'b1)
      nbf_log::error("rready low in the first cycle after reset");
    else if (env.apb.vif.prdata !== expected || env.apb.vif.pslverr !== 1'b0)
      nbf_log::error($sformatf(
                     "apb: 0x%03h reads 0x%08h pslverr %b in the first cycle after reset, expected 0x%08h",
                     addr,
                     env.apb.vif.prdata,
                     env.apb.vif.pslverr,
                     expected
                     ));
  endtask

  // Reset with an ID read held across its release
  task reset_with_read(int cycles);
    bit [31:0] data;
    bit slverr;
    first_cycle_checked = 1'b0;
    fork
      apply_reset(cycles);
      begin
        wait (env.ctl.block_rst_n === 1'b0);
        held_read(RegId, data, slverr);
      end
      begin
        wait (env.ctl.rst_n === 1'b0);
        wait (env.ctl.rst_n === 1'b1);
        wait (env.ctl.block_rst_n === 1'b1);
        check_first_cycle_read(RegId, IdValue);
      end
    join
    if (!first_cycle_checked) nbf_log::error("first cycle after reset not checked");
    if (data !== IdValue || slverr !== 1'b0)
      nbf_log::error($sformatf("apb: held ID read gave 0x%08h pslverr %b", data, slverr));
  endtask

  // Register state right after the reset
  task check_reset_state();
    env.apb.check(RegStatus, 32'h0);
    env.apb.check(RegCurrent, 32'h0);
    env.apb.check(RegLastStatus, 32'h0);
    env.apb.check(RegIrqStatus, 32'h0);
    env.apb.check(RegIrqEnable, 32'h0);
    env.apb.check(RegFrameLength, 32'd1024);
    env.apb.check(RegCntBase, 32'h0);
    env.apb.check(RegErrLogStatus, 32'h0);
  endtask

  // Restart with two clean lines
  task restart_clean(int length, int segs);
    nbf_frame f;
    env.sink.sb = env.sb;
    env.sink.mode = ReadyAlways;
    f = new_frame(1, 1'b0, 0, NCH, length);
    f.tables.push_back(random_table(f, segs));
    f.tables.push_back(random_table(f, segs));
    setup(f, 3000);
    env.stim.fill_noise(rng, 6000);
    void'(env.plan_trigger(40, 1'b0));
    void'(env.plan_trigger(40 + length + Gap + 700, 1'b1));
    env.evaluate();
    env.expect_clean();

    // The sink checks line deadlines from the scoreboard base, which the run only sets once
    // the plan starts. Push it out of reach until then, because the traffic before the reset
    // has already used up the bound of the first line.
    env.sb.base = env.sink.cycle + 1_000_000;
    env.run(1'b0);
  endtask

  // Stream and AXI watch after the reset
  // Before the restart the block has no frame and no line, so any beat or read is stale.
  task watch_idle();
    while (!idle_stop) begin
      @(env.sink.vif.cb);
      if (env.sink.vif.cb.tvalid === 1'b1) stale_beats++;
      if (env.mem.vif.cb.arvalid === 1'b1) early_reads++;
    end
  endtask

  // Reset while a line computes and its beats flow
  task reset_midline();
    int length = 384;
    nbf_frame f;
    bit [31:0] value;
    if (!require(16, 2)) return;
    f = new_frame(1, 1'b0, 0, NCH, length);
    setup_before(f, 2, 24);
    env.apb.write(RegIrqEnable, 32'h1);

    // First line to the end, second line into its beats
    wait_cycles(200);
    pulse_trigger();
    wait_end_of_line(4000);
    wait_cycles(8);
    if (env.apb.vif.irq !== 1'b1) nbf_log::error("irq not high after the first line ended");
    wait_cycles(100);
    pulse_trigger();
    wait_data_beats(40, 4000);

    reset_with_read(6);
    check_reset_state();
    restart_clean(256, 16);
    env.finish();
  endtask

  // Reset while table bursts are outstanding
  task reset_midburst();
    int length = 512;
    nbf_frame f;
    int bursts_before;
    int beats_before;
    if (!require(16, 2)) return;
    f = new_frame(1, 1'b0, 0, NCH, length);
    env.mem.latency = 150;
    setup_before(f, 2, 500);

    // Bursts of the first table in flight
    begin
      int cycles = 0;
      while (env.mem.inflight.size() < 3 && cycles < 2000) begin
        @(env.ctl.cb);
        cycles++;
      end
    end
    if (env.mem.inflight.size() < 3)
      nbf_log::error($sformatf(
                     "only %0d bursts outstanding before the reset", env.mem.inflight.size()));
    bursts_before = env.mem.bursts;
    beats_before  = env.mem.beats_sent;
    wait_cycles(env.mem.latency + 20);
    if (env.mem.inflight.size() == 0 || env.mem.beats_sent == beats_before)
      nbf_log::error("no beat flowing with bursts outstanding at the reset");

    apply_reset(5);
    if (env.mem.inflight.size() != 0)
      nbf_log::error($sformatf(
                     "AXI memory holds %0d bursts after the reset", env.mem.inflight.size()));

    // No read and no beat until the restart commits
    idle_stop = 1'b0;
    beats_before = env.mem.beats_sent;
    bursts_before = env.mem.bursts;
    fork
      watch_idle();
    join_none
    check_reset_state();
    wait_cycles(300);
    idle_stop = 1'b1;
    wait_cycles(1);
    if (env.mem.beats_sent != beats_before)
      nbf_log::error($sformatf(
                     "%0d read beats accepted after the reset before any new burst",
                     env.mem.beats_sent - beats_before
                     ));
    if (env.mem.bursts != bursts_before || early_reads != 0)
      nbf_log::error("read issued after the reset before a commit");
    if (stale_beats != 0)
      nbf_log::error($sformatf("%0d stream beats after the reset", stale_beats));

    env.mem.latency = 64;
    restart_clean(256, 16);
    env.finish();
  endtask

  // Reset while the sink stalls a full output FIFO
  task reset_midstream();
    int length = 384;
    nbf_frame f;
    int held = 0;
    int cycles = 0;
    if (!require(16, 2)) return;
    f = new_frame(1, 1'b0, 0, NCH, length);
    setup_before(f, 2, 24);
    env.sink.mode = ReadyStalls;
    env.sink.stall_every = 1_000_000_000;
    env.sink.stall_len = 1_000_000_000;

    wait_cycles(200);
    pulse_trigger();
    while (held < 64 && cycles < 4000) begin
      @(env.sink.vif.cb);
      cycles++;
      held = env.sink.vif.cb.tvalid === 1'b1 ? held + 1 : 0;
    end
    if (held < 64) nbf_log::error("tvalid never held high by the stall before the reset");

    apply_reset(4);
    env.sink.mode = ReadyAlways;
    idle_stop = 1'b0;
    fork
      watch_idle();
    join_none
    check_reset_state();
    wait_cycles(200);
    idle_stop = 1'b1;
    wait_cycles(1);
    if (stale_beats != 0) nbf_log::error($sformatf("%0d stale beats after the reset", stale_beats));
    if (early_reads != 0) nbf_log::error("read issued after the reset before a commit");
    if (scratch.data_beats + scratch.eol_beats != 0)
      nbf_log::error(
          $sformatf("%0d beats taken by the stalled sink", scratch.data_beats + scratch.eol_beats));

    restart_clean(256, 16);
    env.finish();
  endtask

  // Accesses in the first cycle after the reset
  task reset_first_cycle();
    int length = 256;
    nbf_frame f;
    bit [31:0] data;
    bit slverr;
    bit ready;
    if (!require(16, 2)) return;
    f = new_frame(1, 1'b0, 0, NCH, length);
    setup_before(f, 2, 16);
    wait_cycles(100);

    // Write held across the release, read and trigger right behind it
    first_cycle_checked = 1'b0;
    fork
      apply_reset(4);
      begin
        wait (env.ctl.block_rst_n === 1'b0);
        env.apb.write(RegFrameLength, 32'd333);
      end
      begin
        wait (env.ctl.rst_n === 1'b0);
        wait (env.ctl.rst_n === 1'b1);
        wait (env.ctl.block_rst_n === 1'b1);
        @(negedge env.ctl.clk);
        first_cycle_checked = 1'b1;
        if (env.apb.vif.psel !== 1'b1 || env.apb.vif.penable !== 1'b1 ||
            env.apb.vif.pwrite !== 1'b1)
          nbf_log::error("apb: held write not in its access phase in the first cycle after reset");
        ready = env.apb.vif.pready === 1'b1;
        env.trig.vif.trig = 1'b1;
        env.adc.vif.adc_valid = '1;
        env.adc.vif.adc_data = {NCH{16'h1FFF}};
        @(negedge env.ctl.clk);
        env.trig.vif.trig = 1'b0;
        env.adc.vif.adc_data = '0;
        if (!ready) late_ready("held write", 1);
      end
    join
    if (!first_cycle_checked) nbf_log::error("first cycle after reset not checked");

    // Read in the next access, with no wait state
    held_read(RegFrameLength, data, slverr);
    if (last_waits != 1)
      nbf_log::error($sformatf(
                     "apb: read after the first-cycle write took %0d wait states", last_waits - 1));
    if (data !== 32'd333 || slverr !== 1'b0)
      nbf_log::error(
          $sformatf(
          "apb: FRAME_LENGTH reads 0x%08h pslverr %b after the first-cycle write", data, slverr));
    env.apb.check(RegStatus, 32'h0);
    env.apb.check(RegCurrent, 32'h0);
    env.apb.check(RegCntBase, 32'h0);
    env.apb.check(RegLastMisLo, 32'h0);
    env.apb.check(RegLastSatLo, 32'h0);

    // The ignored trigger must not take line 0
    restart_clean(256, 16);
    env.finish();
  endtask

endclass
