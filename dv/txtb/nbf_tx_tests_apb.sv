// Register file tests: counter and log clears, and byte strobes on CTRL and the shadow registers
class nbf_tx_tests_apb extends nbf_tx_tests_faults;
  int compared;

  function new(nbf_tx_env env);
    super.new(env);
  endfunction

  virtual task run_more(string name, output bit found);
    found = 1'b1;
    case (name)
      "regs_counter_clear": regs_counter_clear();
      "regs_ctrl_strobes": regs_ctrl_strobes();
      default: super.run_more(name, found);
    endcase
  endtask

  // Checked accesses
  task write_checked(bit [11:0] addr, bit [31:0] data, bit [3:0] strb, longint at = 0);
    bit [31:0] rdata;
    bit slverr;
    bit want_err = nbf_tx_regs_model::kind(addr) < 2;
    env.apb.access(1'b1, addr, data, strb, at, rdata, slverr);
    compared++;
    env.expect_that(slverr == want_err,
                    $sformatf("write 0x%03h strobes %4b: pslverr %b, expected %b", addr, strb,
                              slverr, want_err));
  endtask

  // Only while the model is quiet, because the value is taken from the model's present view
  task check_reg(bit [11:0] addr, output bit [31:0] value);
    bit [31:0] want;
    bit slverr;
    bit want_err = nbf_tx_regs_model::kind(addr) == 0;
    env.apb.access(1'b0, addr, 32'd0, 4'd0, 0, value, slverr);
    if (!env.model.regs.exact(addr, want))
      want = nbf_tx_regs_model::from_view(env.model.regs.view(), addr);
    compared++;
    env.expect_that(slverr == want_err,
                    $sformatf("read 0x%03h: pslverr %b, expected %b", addr, slverr, want_err));
    env.expect_that(value == want,
                    $sformatf("read 0x%03h gives 0x%08h, model 0x%08h", addr, value, want));
  endtask

  task check_counters(output bit [31:0] values[TxNumCounters]);
    for (int j = 0; j < TxNumCounters; j++) check_reg(12'(TxRegCntBase + 4 * j), values[j]);
  endtask

  task check_log(output bit [31:0] status, output bit [31:0] head);
    check_reg(TxRegErrLogStatus, status);
    check_reg(TxRegErrLogHead, head);
  endtask

  // One bad CRC and one good event
  task bad_and_good_frame();
    nbf_tx_frame f = new_frame(2, 1);
    fill_good(f, 60);
    f.descs[0].crc_xor = 32'h8000_0001;
    env.run_frame(f);
    env.wait_slots(env.model.slots.size() + 2);
    env.wait_quiet();
  endtask

  // Records and syncs that step most counters: a bad CRC, an early sync, an inhibit in an
  // event and a missing sync
  task busy_frame();
    nbf_tx_frame f = new_frame(4, 1);
    fill_good(f, 60);
    f.descs[1].crc_xor = 1;
    f.external = 1'b1;
    f.sync_timeout = 100;
    env.run_frame(f);
    for (int k = 0; k < 4; k++) begin
      env.wait_slots(k + 1);
      if (k == 1) env.pins.sync_pulse(env.model.slot_start + 30, 2);
      if (k == 2) env.pins.inhibit_pulse(env.model.slot_start + 10, 3);
      if (k < 3) env.pins.sync_pulse(env.model.due - 3 + 2 * k, 2);
    end
    env.wait_quiet();
  endtask

  task regs_counter_clear();
    bit [31:0] counts[TxNumCounters];
    bit [31:0] counts_before[TxNumCounters];
    bit [31:0] status;
    bit [31:0] head;
    bit [31:0] status_before;
    bit [31:0] head_before;
    bit [31:0] v;
    nbf_tx_frame f;
    longint x;
    int first;
    int stepped;

    // A frame with fired and flagged records
    busy_frame();
    foreach (env.model.regs.counters[j]) stepped += int'(env.model.regs.counters[j] != 0);
    env.expect_that(stepped >= 5, $sformatf("model steps %0d counters", stepped));
    env.expect_that(env.model.regs.counters[CntFired] > 0 && env.model.regs.counters[CntCrc] == 1,
                    "model counts fired and CRC records");
    env.expect_that(env.model.regs.log.size() >= 2, "model logs the flagged records");
    check_counters(counts_before);
    check_log(status_before, head_before);

    // Counter clear leaves the log alone
    write_checked(TxRegCounterClear, 32'h1, 4'hF);
    env.wait_cycles(6);
    foreach (env.model.regs.counters[j])
      env.expect_that(env.model.regs.counters[j] == 0, "model clears every counter");
    check_counters(counts);
    foreach (counts[j]) env.expect_that(counts[j] == 0, $sformatf("counter %0d reads 0", j));
    check_log(status, head);
    env.expect_that(status == status_before && head == head_before,
                    "counter clear leaves the error log");

    // COUNTER_CLEAR reads 0 and completes without an error
    check_reg(TxRegCounterClear, v);
    env.expect_that(v == 0, "COUNTER_CLEAR reads 0");

    // Second frame, then clears that must not act
    bad_and_good_frame();
    check_counters(counts_before);
    check_log(status_before, head_before);
    env.expect_that(status_before[4:0] > 0, "entries in the log");
    write_checked(TxRegCounterClear, 32'h3, 4'b1110);
    write_checked(TxRegCounterClear, 32'h3, 4'b0000);
    write_checked(TxRegCounterClear, 32'h0, 4'hF);
    write_checked(TxRegCounterClear, 32'hFFFF_FFFC, 4'hF);
    env.wait_cycles(6);
    check_counters(counts);
    foreach (counts[j])
      env.expect_that(counts[j] == counts_before[j], $sformatf("counter %0d kept", j));
    check_log(status, head);
    env.expect_that(status == status_before && head == head_before, "log kept");

    // Log clear leaves the counters alone
    write_checked(TxRegCounterClear, 32'h2, 4'b0001);
    env.wait_cycles(6);
    env.expect_that(env.model.regs.log.size() == 0, "model empties the log");
    check_counters(counts);
    foreach (counts[j])
      env.expect_that(counts[j] == counts_before[j], $sformatf("counter %0d kept by log clear", j));
    check_reg(TxRegErrLogStatus, status);
    env.expect_that(status == 0, "ERRLOG_STATUS reads 0");
    check_reg(TxRegErrLogPop, v);
    env.expect_that(!v[31], "nothing to pop");
    check_reg(TxRegErrLogStatus, status);
    check_reg(TxRegCounterClear, v);

    // The record of a slot ending in x is counted in x + 1. A clear in that cycle after slot 0
    // keeps the count, and one a cycle later after slot 1 clears it.
    f = new_frame(3, 1);
    fill_good(f, 60);
    foreach (f.descs[k]) f.descs[k].interval += 40;
    first = env.model.slots.size();
    env.run_frame(f);
    for (int k = 0; k < 2; k++) begin
      env.wait_slots(first + k + 1);
      x = env.model.due + 1 + k;
      write_checked(TxRegCounterClear, 32'h1, 4'hF, x);
      env.wait_until(x + 10);
      check_reg(TxRegCntBase + 4 * CntFired, v);
      env.expect_that(v == (k == 0 ? 1 : 0),
                      $sformatf("CNT_FIRED after a clear %0d cycles after the slot end", 1 + k));
    end
    env.wait_quiet();
    check_counters(counts);
    env.expect_that(counts[CntFired] == 1, "the last record counted after the clears");
    finish_frame();
    env.expect_that(compared >= 60, $sformatf("%0d checked accesses", compared));
  endtask

  // CTRL with lane 0 unwritten, then the shadow registers with partial strobes
  task regs_ctrl_strobes();
    nbf_tx_frame f;
    bit [31:0] v;
    bit [31:0] go;
    int bursts;
    int slots;
    int records;
    int fetched;
    bit [11:0] shadows[$] = '{
        TxRegFrameBase, TxRegFrameStride, TxRegFrameEvents, TxRegFrameRepeat, TxRegT0Offset,
        TxRegDeadTime, TxRegMaxOn, TxRegAbortClamp, TxRegFallback, TxRegSyncTimeout,
        TxRegRxTrigDefault, TxRegIrqEnable
    };

    // ENABLE and COMMIT without lane 0 start nothing
    f = new_frame(3, 0);
    fill_good(f, 60);
    env.place(f);
    env.write_settings(f);
    go = env.ctrl_word(1, 1, 0, 0, f.external, f.align);
    bursts = env.mem.bursts;
    for (int j = 0; j < 2; j++) begin
      write_checked(TxRegCtrl, go | 32'hFFFF_FF00, j == 0 ? 4'b1110 : 4'b0000);
      env.wait_cycles(20);
      env.expect_that(!env.model.running && env.model.frame_starts.size() == 0,
                      "model starts no frame");
      env.expect_that(env.mem.bursts == bursts, "no read address on the AXI port");
      check_reg(TxRegStatus, v);
      env.expect_that(!v[0], "STATUS.RUNNING stays 0");
      check_reg(TxRegCtrl, v);
      env.expect_that(v == 0, "CTRL unchanged");
    end

    // Lane 0 alone starts the frame
    write_checked(TxRegCtrl, go, 4'b0001);
    env.wait_slots(1);
    env.expect_that(env.model.frame_starts.size() == 1, "model starts the frame");
    env.expect_that(env.mem.bursts > bursts, "descriptor fetched");
    env.apb.read(TxRegStatus, v);
    env.apb.read(TxRegCtrl, v);
    compared++;
    env.expect_that(v == env.ctrl_word(1, 0, 0, 0, f.external, f.align), "CTRL reads ENABLE");

    // ABORT and STOP without lane 0 during an event change nothing
    env.wait_slots(2);
    records = env.model.records.size();
    write_checked(TxRegCtrl, env.ctrl_word(1, 0, 0, 1, f.external, f.align), 4'b1110,
                  env.model.slot_start + 6);
    write_checked(TxRegCtrl, env.ctrl_word(1, 0, 1, 0, f.external, f.align), 4'b1110);
    write_checked(TxRegCtrl, env.ctrl_word(0, 0, 1, 1, f.external, f.align), 4'b0000);
    slots = env.model.slots.size();
    env.wait_slots(slots + 3);
    env.expect_that(env.model.running, "frame still running");
    env.expect_that(env.model.count_flag(7) == 0, "no record aborted");
    env.expect_that(env.model.records.size() > records && env.model.count_fired() ==
                    env.model.records.size(), "every record fired");

    // ABORT on lane 0 acts
    write_checked(TxRegCtrl, env.ctrl_word(1, 0, 0, 1, f.external, f.align), 4'b0001,
                  env.model.slot_start + 6);
    env.wait_quiet();
    env.expect_that(!env.model.running, "ABORT ends the frame");
    check_reg(TxRegStatus, v);
    env.expect_that(!v[0], "STATUS.RUNNING 0 after ABORT");

    // Shadow registers take only the strobed lanes
    foreach (shadows[j]) begin
      for (int n = 0; n < 6; n++) begin
        bit [31:0] data = 32'(rng.next());
        bit [3:0] strb = 4'(rng.range(0, 15));
        write_checked(shadows[j], data, strb);
        check_reg(shadows[j], v);
      end
    end
    env.apb.write(TxRegIrqEnable, 32'h0);
    env.apb.write(TxRegIrqStatus, 32'hFF);

    // A frame whose base and stride were completed by partial writes, ended by STOP on lane 0
    f = new_frame(3, 0);
    fill_good(f, 60);
    env.place(f);
    env.write_settings(f);
    write_checked(TxRegFrameBase, f.base ^ 32'h00FF_FF00, 4'hF);
    write_checked(TxRegFrameBase, f.base ^ 32'hFF00_0000, 4'b0110);
    write_checked(TxRegFrameBase, f.base, 4'b1000);
    write_checked(TxRegFrameStride, f.stride | 32'hFF00_0000, 4'b0111);
    check_reg(TxRegFrameBase, v);
    env.expect_that(v == f.base, "FRAME_BASE assembled from lanes");
    check_reg(TxRegFrameStride, v);
    env.expect_that(v == f.stride, "FRAME_STRIDE lane 3 not written");
    env.commit(f);
    env.wait_slots(env.model.slots.size() + 2);
    fetched = 0;
    foreach (env.model.fetched[j]) fetched += int'(env.model.fetched[j].addr == f.addr(1));
    env.expect_that(fetched > 0, "descriptor 1 read from the assembled base");
    slots = env.model.slots.size();
    write_checked(TxRegCtrl, env.ctrl_word(1, 0, 1, 0, f.external, f.align), 4'b1110);
    env.wait_slots(slots + 2);
    env.expect_that(env.model.running, "STOP without lane 0 keeps the frame");
    write_checked(TxRegCtrl, env.ctrl_word(1, 0, 1, 0, f.external, f.align), 4'b0001);
    finish_frame();
    env.expect_that(!env.model.running, "STOP on lane 0 ends the frame");
    env.expect_that(compared >= 90, $sformatf("%0d checked accesses", compared));
  endtask
endclass
