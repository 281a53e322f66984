// Register access, effective settings, interrupts, counters and the error log
class nbf_tx_tests_regs extends nbf_tx_tests_abort;
  function new(nbf_tx_env env);
    super.new(env);
  endfunction

  virtual task run_more(string name, output bit found);
    found = 1'b1;
    case (name)
      "regs_access": regs_access();
      "regs_effective": regs_effective();
      "regs_irq": regs_irq();
      "regs_log_overflow": regs_log_overflow();
      "regs_same_cycle": regs_same_cycle();
      default: super.run_more(name, found);
    endcase
  endtask

  // Reset values, unmapped offsets, read-only writes, byte lanes and address bits 1:0
  task regs_access();
    bit [11:0] writable[$] = '{
        TxRegFrameBase, TxRegFrameStride, TxRegFrameEvents, TxRegFrameRepeat, TxRegT0Offset,
        TxRegDeadTime, TxRegMaxOn, TxRegAbortClamp, TxRegFallback, TxRegSyncTimeout,
        TxRegRxTrigDefault, TxRegIrqEnable
    };
    bit [31:0] v;
    nbf_tx_frame f;
    env.need_driven = 1'b0;
    env.read_all();
    for (int a = 0; a < 4096; a += 4) begin
      if (nbf_tx_regs_model::kind(12'(a)) == 0 && (a < 'h100 || a % 256 == 0 || a == 'hFFC)) begin
        env.apb.read(12'(a), v);
        env.apb.write(12'(a), 32'hFFFF_FFFF);
      end
    end
    for (int a = 0; a <= 'h0B8; a += 4) begin
      if (nbf_tx_regs_model::kind(12'(a)) == 1) env.apb.write(12'(a), 32'hFFFF_FFFF);
    end
    env.read_all();
    foreach (writable[j]) begin
      for (int lane = 0; lane < 4; lane++) begin
        env.apb.write(writable[j], 32'hA5C3_5A3C ^ (32'h0101_0101 << lane), 4'(1 << lane));
        env.apb.read(writable[j], v);
      end
      env.apb.write(writable[j] | 12'(rng.range(1, 3)), 32'hFFFF_FFFF, 4'hF);
      env.apb.read(writable[j] | 12'(rng.range(1, 3)), v);
      env.apb.write(writable[j], 32'h0);
      env.apb.read(writable[j], v);
    end

    // CTRL lanes: a commit on lane 1 alone does nothing
    env.apb.write(TxRegCtrl, 32'h0000_0033, 4'b1110);
    env.apb.read(TxRegCtrl, v);
    env.apb.write(TxRegCtrl, 32'hFFFF_FFF1, 4'b0001);
    env.apb.read(TxRegCtrl, v);
    env.apb.write(TxRegCtrl, 32'h0000_0000, 4'b0001);
    env.apb.read(TxRegCtrl, v);
    env.apb.write(TxRegIrqStatus, 32'hFF);
    env.read_all();

    // One frame so that the record registers hold something, then the same again
    f = new_frame(2, 1);
    fill_good(f);
    env.run_frame(f);
    env.wait_slots(2);
    finish_frame();
    for (int a = 0; a <= 'h0B8; a += 4) begin
      if (nbf_tx_regs_model::kind(12'(a)) == 1) env.apb.write(12'(a), 32'h0);
    end
    env.read_all();
    env.need_driven = 1'b1;
  endtask

  // The effective value of each setting that has one, seen through the slots
  task regs_effective();
    nbf_tx_frame f;
    longint fs;

    // FRAME_EVENTS 0 plays one event per frame, DEAD_TIME 0 means 1
    f = new_frame(1, 2);
    f.events = 0;
    f.dead_time = 0;
    f.descs.push_back(good_desc(f, 0, 4));
    f.descs[0].steps = 3;
    f.descs[0].level[0] = 2'd1;
    f.descs[0].level[1] = 2'd0;
    f.descs[0].hold[1] = 6'd1;
    f.descs[0].level[2] = 2'd2;
    f.descs[0].interval = 24'(f.descs[0].min_interval(env.nch, 0) + 10);
    env.run_frame(f);
    env.wait_slots(2);
    env.wait_quiet();
    env.expect_that(env.model.records[1].event_no == 0 && env.model.records[1].frame == 1,
                    "FRAME_EVENTS 0 counts as 1");
    env.expect_that(env.model.count_fired() == 2, "DEAD_TIME 0 counts as 1");

    // FALLBACK_INTERVAL below 256, and below FireLatency + T0_OFFSET + 1
    for (int pass = 0; pass < 2; pass++) begin
      f = new_frame(2, 1);
      fill_good(f);
      f.fallback = pass == 0 ? 17 : 300;
      f.t0_offset = pass == 0 ? 0 : 400;
      f.rx_trig_default = pass == 1;
      env.mem.never_answer = 1'b1;
      env.run_frame(f);
      env.wait_frame_start(env.model.frame_starts.size() - 1, fs);
      env.wait_slots(env.model.slots.size() + 2);
      env.expect_that(env.model.slots[$].start - env.model.slots[$-1].start == (pass == 0 ? 256 : 405),
                      "effective fallback interval");
      while (env.model.running) env.wait_cycles(1);
      env.wait_cycles(20);
      env.mem.never_answer = 1'b0;
      env.wait_quiet();
    end

    // SYNC_TIMEOUT 0 means 1
    f = new_frame(3, 1);
    fill_good(f, 30);
    f.external = 1'b1;
    f.sync_timeout = 0;
    env.run_frame(f);
    env.wait_slots(env.model.slots.size() + 3);
    env.wait_quiet();
    env.expect_that(env.model.count_flag(6) == 3, "every slot at its timeout of one cycle");

    // ABORT_CLAMP 0 clamps for no cycle
    f = new_frame(2, 1);
    fill_good(f, 30);
    foreach (f.descs[k]) f.descs[k].enable[0] = 1'b1;
    f.abort_clamp = 0;
    env.run_frame(f);
    env.wait_slots(env.model.slots.size() + 1);
    env.pins.inhibit_pulse(env.model.slot_start + 4 + int'(f.descs[0].delay[0]) + 1, 2);
    finish_frame();
    env.expect_that(env.model.count_flag(7) == 1, "the first event aborted");
  endtask

  // Each interrupt source, irq_o under each enable, and write-one-to-clear
  task regs_irq();
    nbf_tx_frame f = new_frame(4, 1);
    bit [31:0] v;
    fill_good(f, 60);
    f.descs[1].crc_xor = 1;
    f.external = 1'b1;
    f.sync_timeout = 100;
    env.apb.write(TxRegIrqEnable, 32'h01);
    env.run_frame(f);
    for (int k = 0; k < 4; k++) begin
      env.wait_slots(k + 1);
      env.apb.write(TxRegIrqEnable, 32'(1 << rng.range(0, 7)));
      if (k == 1) env.pins.sync_pulse(env.model.slot_start + 30, 2);
      if (k == 2) env.pins.inhibit_pulse(env.model.slot_start + 10, 3);
      if (k < 3) env.pins.sync_pulse(env.model.due - 3 + 2 * k, 2);
      env.apb.read(TxRegIrqStatus, v);
    end
    env.wait_quiet();
    for (int b = 0; b < 8; b++) begin
      env.apb.write(TxRegIrqEnable, 32'(1 << b));
      env.apb.read(TxRegIrqStatus, v);
      env.apb.write(TxRegIrqStatus, 32'(1 << b));
      env.apb.read(TxRegIrqStatus, v);
    end
    env.apb.write(TxRegIrqEnable, 32'hFF);
    finish_frame();
    env.expect_that(env.model.early_syncs.size() > 0, "an early sync");
  endtask

  // 19 flagged records in a log of 16, then the log read out in order
  task regs_log_overflow();
    nbf_tx_frame f = new_frame(20, 1);
    fill_good(f, 40);
    f.fallback = 300;
    for (int k = 0; k < 19; k++) f.descs[k].crc_xor = 32'(k + 1);
    env.run_frame(f);
    env.wait_slots(20);
    env.wait_quiet();
    env.read_all();
    env.drain_log(20);
    env.read_all();
    env.apb.write(TxRegCounterClear, 32'h3);
    env.read_all();
    finish_frame();
    env.expect_that(env.model.regs.lost_records == 3, "three records lost");
  endtask

  // Counter clear, interrupt clear, log clear and log pop placed from two cycles before
  // to five cycles after the slot end whose record they meet. The scoreboard compares
  // every read and irq_o throughout, and each trial also checks its outcome by the rule.
  task regs_same_cycle();
    nbf_tx_frame f = new_frame(2, 0);
    int kinds = 4;
    bit [31:0] v;
    fill_good(f, 40);
    f.fallback = 300;
    foreach (f.descs[k]) f.descs[k].crc_xor = 1;
    env.need_driven = 1'b0;
    env.run_frame(f);

    // Fill the log for the pop trials
    env.wait_slots(18);
    for (int kind = 0; kind < kinds; kind++) begin
      for (int d = -2; d <= 5; d++) begin
        longint x;
        longint w;
        bit [31:0] status_before;
        env.wait_slots(env.model.slots.size() + 1);
        x = env.model.due;
        w = x + d;
        if (kind == 3) env.apb.read(TxRegErrLogStatus, status_before);
        case (kind)
          0: env.apb.write(TxRegCounterClear, 32'h1, 4'hF, w);
          1: env.apb.write(TxRegIrqStatus, 32'h02, 4'hF, w);
          2: env.apb.write(TxRegCounterClear, 32'h2, 4'hF, w);
          default: env.apb.read(TxRegErrLogPop, v, w);
        endcase
        env.wait_until(x + 10);
        case (kind)
          0: begin
            env.apb.read(TxRegCntBase + 4 * CntSkipped, v);
            same_cycle_verdict("counter clear", d, v == 1, v == 0);
          end
          1: begin
            env.apb.read(TxRegIrqStatus, v);
            same_cycle_verdict("interrupt clear", d, v[1], !v[1]);
          end
          2: begin
            env.apb.read(TxRegErrLogStatus, v);
            same_cycle_verdict("log clear", d, v[4:0] == 1, v[4:0] == 0);
          end
          default: begin
            env.apb.read(TxRegErrLogStatus, v);
            same_cycle_verdict("pop of a full log", d,
                               v[4:0] == 16 && v[31:16] == status_before[31:16],
                               v[4:0] == 15 && v[31:16] == status_before[31:16] + 1);
          end
        endcase

        // A clear away from any record before the next trial
        env.wait_until(x + 60);
        if (kind == 3) continue;
        env.apb.write(TxRegCounterClear, 32'h3);
        env.apb.write(TxRegIrqStatus, 32'hFF);
        env.wait_cycles(8);
        if (kind == 2 && d == 5) env.wait_slots(env.model.slots.size() + 17);
      end
    end
    env.apb.write(TxRegCounterClear, 32'h3);
    env.apb.write(TxRegIrqStatus, 32'hFF);
    env.wait_cycles(8);
    env.stop();
    finish_frame();
  endtask

  // The register file takes the record of a slot that ends in x in cycle x + 1, so an
  // access phase up to x + 1 leaves the record's effect and a later one wins
  function void same_cycle_verdict(string what, int d, bit record_kept, bit access_won);
    bit ok = d <= 1 ? record_kept : access_won;
    $display("SAME_CYCLE %s at %0d: %s", what, d, record_kept ? "record kept" :
             access_won ? "access won" : "neither");
    env.expect_that(ok, $sformatf("%s %0d cycles after the slot end", what, d));
  endfunction
endclass
