// Register file tests at the top level
class nbf_tests_regs extends nbf_tests;

  // End-of-line beats taken at the stream port, with the cycle of the handshake
  longint eol_cycle[$];
  bit [63:0] eol_word[$];
  bit eol_watching;
  bit checks_done;

  function new(nbf_env env);
    super.new(env);
  endfunction

  virtual task run_extra(string name, output bit found);
    found = 1'b1;
    case (name)
      "regs_reset_access": regs_reset_access();
      "regs_irq_sources": regs_irq_sources();
      "regs_log_counters": regs_log_counters();
      "regs_shadow_timing": regs_shadow_timing();
      "regs_commit_fetch": regs_commit_fetch();
      "frame_lines_zero": frame_lines_zero();
      default: super.run_extra(name, found);
    endcase
  endtask

  // Stream monitor
  task watch_eol();
    virtual nbf_axis_if axis = env.sink.vif;
    if (eol_watching) return;
    eol_watching = 1'b1;
    forever begin
      @(axis.cb);
      // tready is driven by the sink one skew after the edge, so its raw value here is the
      // one the block sampled at this edge
      if (axis.cb.tvalid === 1'b1 && axis.cb.tlast === 1'b1 && axis.tready === 1'b1) begin
        eol_cycle.push_back(env.ctl.cb.cycle);
        eol_word.push_back(axis.cb.tdata);
      end
    end
  endtask

  function longint now();
    return env.ctl.cb.cycle;
  endfunction

  // Register checks
  task expect_value(bit [11:0] addr, bit [31:0] expected, bit [31:0] mask, string what);
    bit [31:0] value;
    env.apb.read(addr, value);
    if ((value & mask) !== (expected & mask))
      nbf_log::error($sformatf(
                     "%s: 0x%03h reads 0x%08h, expected 0x%08h (mask 0x%08h)",
                     what,
                     addr,
                     value,
                     expected,
                     mask
                     ));
  endtask

  task expect_irq_pin(string what);
    bit [31:0] status;
    bit [31:0] enable;
    env.apb.read(RegIrqStatus, status);
    env.apb.read(RegIrqEnable, enable);
    repeat (2) @(env.ctl.cb);
    if (env.apb_vif.irq !== |(status[6:0] & enable[6:0]))
      nbf_log::error($sformatf(
                     "%s: irq_o %b with IRQ_STATUS 0x%02h and IRQ_ENABLE 0x%02h",
                     what,
                     env.apb_vif.irq,
                     status,
                     enable
                     ));
  endtask

  function bit [31:0] channel_mask(int word);
    bit [31:0] mask = '0;
    for (int k = 0; k < 32; k++) if (32 * word + k < NCH) mask[k] = 1'b1;
    return mask;
  endfunction

  // Every register that reads the same after reset, with the bits that must match
  task check_reset_values(string what);
    bit [11:0] addr [$];
    bit [31:0] value[$];
    bit [31:0] mask [$];
    addr = '{
        RegId,
        RegVersion,
        RegCtrl,
        RegStatus,
        RegFrameBase,
        RegFrameStride,
        RegFrameLines,
        RegFrameMode,
        RegFrameLength,
        RegStuckRun,
        RegWatchdog,
        RegOutShift,
        RegChEnableLo,
        RegChEnableHi,
        RegIrqStatus,
        RegIrqEnable,
        RegLastStatus,
        RegLastInfo,
        RegErrLogStatus,
        RegCurrent,
        RegCounterClear
    };
    value = '{
        IdValue,
        VersionValue,
        32'h0,
        32'h0,
        32'h0,
        32'h0,
        32'h1,
        32'h0040_0002,
        32'd1024,
        32'd256,
        32'h1_0000,
        32'd4,
        32'hFFFF_FFFF,
        32'hFFFF_FFFF,
        32'h0,
        32'h0,
        32'h0,
        32'h0,
        32'h0,
        32'h0,
        32'h0
    };
    foreach (addr[k]) mask.push_back('1);
    for (int k = 0; k < 8; k++) begin
      addr.push_back(12'(RegLastSatLo + 4 * k));
      value.push_back('0);
      mask.push_back('1);
    end
    for (int k = 0; k < NumCounters; k++) begin
      addr.push_back(12'(RegCntBase + 4 * k));
      value.push_back('0);
      mask.push_back('1);
    end
    for (int k = 0; k < 64; k++) begin
      addr.push_back(12'(RegCoefBase + 4 * k));
      value.push_back(k % 4 == 1 ? 32'd4096 : 32'd0);
      mask.push_back(32'h3FFF);
    end
    foreach (addr[k]) expect_value(addr[k], value[k], mask[k], what);
    expect_value(RegErrLogPop, 32'h0, '1, what);
  endtask

  // Writes with every byte lane alone, then a write with no lane
  task check_strobes(bit [11:0] addr, bit [31:0] mask);
    bit [31:0] expected = '0;
    env.apb.write(addr, 32'h0);
    expect_value(addr, 32'h0, mask, "zeros");
    env.apb.write(addr, 32'hA5C3_5A3C);
    expect_value(addr, 32'hA5C3_5A3C, mask, "pattern");
    env.apb.write(addr, 32'hFFFF_FFFF);
    expect_value(addr, 32'hFFFF_FFFF, mask, "ones");
    env.apb.write(addr, 32'h0);
    for (int lane = 0; lane < 4; lane++) begin
      env.apb.write(addr, 32'hFFFF_FFFF, 4'(1 << lane));
      expected[8*lane+:8] = 8'hFF;
      expect_value(addr, expected, mask, $sformatf("strobe lane %0d", lane));
    end
    env.apb.write(addr, 32'h0, 4'b0000);
    expect_value(addr, expected, mask, "no strobe");
    env.apb.write(addr, 32'h0, 4'b0110);
    expect_value(addr, 32'hFF00_00FF, mask, "strobes 0110");
  endtask

  // The block reset again, with the first access placed relative to the end of the internal reset
  task pulse_reset(int lead_cycles);
    @(posedge env.ctl.clk);
    #1;
    env.ctl.rst_n = 1'b0;
    repeat (4) @(posedge env.ctl.clk);
    #1;
    env.ctl.rst_n = 1'b1;
    repeat (lead_cycles) @(posedge env.ctl.clk);
  endtask

  task regs_reset_access();
    bit [11:0] read_only[$];
    bit [11:0] unmapped[$] = '{
        12'h038,
        12'h03C,
        12'h048,
        12'h04C,
        12'h058,
        12'h05C,
        12'h0D0,
        12'h0D4,
        12'h0FC,
        12'h200,
        12'h210,
        12'h410,
        12'h810,
        12'h890,
        12'hFFC
    };
    bit [11:0] writable[$];
    bit [31:0] writable_mask[$];
    bit [31:0] value;
    bit [31:0] previous;
    bit error;

    // Reset values
    check_reset_values("reset value");

    // Read-only registers refuse writes
    read_only = '{
        RegId,
        RegVersion,
        RegStatus,
        RegLastStatus,
        RegLastInfo,
        RegErrLogPop,
        RegErrLogStatus,
        RegCurrent
    };
    for (int k = 0; k < 8; k++) read_only.push_back(12'(RegLastSatLo + 4 * k));
    for (int k = 0; k < NumCounters; k++) read_only.push_back(12'(RegCntBase + 4 * k));
    foreach (read_only[k]) begin
      env.apb.read(read_only[k], previous);
      env.apb.write(read_only[k], ~previous, 4'hF, 1'b1);
      expect_value(read_only[k], previous, '1, "read-only after write");
    end

    // Unmapped offsets, some of them aliases of mapped ones under a partial decode
    foreach (unmapped[k]) begin
      env.apb.write(unmapped[k], 32'hFFFF_FFFF, 4'hF, 1'b1);
      env.apb.read(unmapped[k], value, 1'b1);
    end
    check_reset_values("after refused writes");

    // Write-only and write-one-to-clear registers with nothing to act on
    env.apb.write(RegCounterClear, 32'h3);
    expect_value(RegCounterClear, 32'h0, '1, "COUNTER_CLEAR");
    env.apb.write(RegIrqStatus, 32'hFFFF_FFFF);
    expect_value(RegIrqStatus, 32'h0, '1, "IRQ_STATUS without events");

    // Read-write and shadow registers
    writable = '{
        RegFrameBase,
        RegFrameStride,
        RegFrameLines,
        RegFrameMode,
        RegFrameLength,
        RegStuckRun,
        RegWatchdog,
        RegOutShift,
        RegChEnableLo,
        RegChEnableHi,
        RegIrqEnable
    };
    // The frame base and stride address 8-byte words, so their low bits are not required to
    // hold. The channel enable bits are checked for the channels of this build only.
    writable_mask = '{
        32'hFFFF_FFF8,
        32'hFFFF_FFF8,
        32'h0000_FFFF,
        32'h007F_3F07,
        32'h0000_7FFF,
        32'h0000_FFFF,
        32'h00FF_FFFF,
        32'h0000_000F,
        channel_mask(0),
        channel_mask(1),
        32'h0000_007F
    };
    for (int k = 0; k < 64; k++) begin
      writable.push_back(12'(RegCoefBase + 4 * k));
      writable_mask.push_back(32'h3FFF);
    end
    foreach (writable[k]) begin
      if (writable_mask[k] == 0) continue;
      env.apb.read(writable[k], previous);
      check_strobes(writable[k], writable_mask[k]);
      env.apb.write(writable[k], previous);
    end

    // Address bits 1:0
    env.apb.write(RegFrameBase | 12'h3, 32'h0BAD_CAF8);
    expect_value(RegFrameBase | 12'h1, 32'h0BAD_CAF8, 32'hFFFF_FFF8, "address bits 1:0");

    // CTRL pulses read back as zero, and a commit without its byte lane does nothing
    env.apb.write(RegFrameBase, 32'h0000_8000);
    env.apb.write(RegCtrl, 32'h0000_000E, 4'b1110);
    expect_value(RegCtrl, 32'h0, '1, "CTRL with lane 0 off");
    expect_value(RegStatus, 32'h0, 32'h12, "STATUS after a masked commit");
    env.apb.write(RegCtrl, 32'h0000_0008);
    expect_value(RegCtrl, 32'h0, '1, "CTRL after COEF_COMMIT");
    expect_value(RegStatus, 32'h10, 32'h10, "STATUS.COEF_PENDING");
    env.apb.write(RegCtrl, 32'h0000_0002);
    expect_value(RegCtrl, 32'h0, '1, "CTRL after COMMIT");
    expect_value(RegStatus, 32'h2, 32'h2, "STATUS.FRAME_ACTIVE after COMMIT");
    env.apb.write(RegCtrl, 32'h0000_0004);
    expect_value(RegCtrl, 32'h0, '1, "CTRL after STOP");
    expect_value(RegStatus, 32'h0, 32'h2, "STATUS.FRAME_ACTIVE after STOP");
    env.apb.write(RegCtrl, 32'hFFFF_FFF1);
    expect_value(RegCtrl, 32'h1, '1, "CTRL.ENABLE");
    repeat (40) @(env.ctl.cb);
    expect_value(RegStatus, 32'h1, 32'h1, "STATUS.LOCKED");
    env.apb.write(RegCtrl, 32'h0);

    // Reset restores every value, and an access in the first cycle after it completes
    pulse_reset(1);
    env.apb.read(RegId, value);
    if (value !== IdValue) nbf_log::error($sformatf("first read after reset gives 0x%08h", value));
    check_reset_values("after a second reset");
    pulse_reset(1);
    env.apb.write(RegFrameStride, 32'h0000_1238);
    expect_value(RegFrameStride, 32'h0000_1238, '1, "first write after reset");

    // Started while the internal reset is still asserted, held until it ends
    pulse_reset(0);
    env.apb.access(1'b0, RegVersion, 32'h0, 4'h0, value, error);
    if (value !== VersionValue || error)
      nbf_log::error($sformatf("read held over reset gives 0x%08h, pslverr %0b", value, error));
    expect_value(RegFrameStride, 32'h0, '1, "FRAME_STRIDE after reset");
  endtask

  // Interrupt sources
  task regs_irq_sources();
    int len = 64;
    int attempts = 6;
    nbf_frame f;
    int corrupt[$];
    if (!require(16, 2)) return;
    f = new_frame(1, 1'b0, 0, 16, len);
    for (int k = 0; k < 23 + attempts; k++) f.tables.push_back(random_table(f, 4));
    env.mem.latency = 32;
    setup(f, 4200 + 100 * attempts);
    env.stim.fill_noise(rng, 6000);
    corrupt.push_back(1);
    for (int k = 0; k < attempts; k++) corrupt.push_back(23 + k);
    foreach (corrupt[k]) corrupt_table(f, corrupt[k]);
    env.apb.write(RegIrqEnable, 32'h7F);

    // Line 0 clean, line 1 with a bad CRC
    void'(env.plan_trigger(40));
    void'(env.plan_trigger(720));

    // Line 2 clean, line 3 retired, then the watchdog is switched off again. The watchdog is
    // armed just after a trigger because its count is already past 300 before it.
    void'(env.plan_trigger(1320));
    env.plan_write(1325, RegWatchdog, 32'd300);
    void'(env.plan_retire(1620));
    env.plan_write(1770, RegWatchdog, 32'd0);

    // Line 4 truncated by a stall
    void'(env.plan_trigger(1980));
    env.sink.stall_first = 1980 + Lag + 4;
    env.sink.stall_last  = 1980 + Lag + 200;

    // 17 empty lines and a clean one
    for (int k = 0; k < 18; k++) void'(env.plan_trigger(2900 + k));

    // Invalid lines whose end-of-line beats are released against a clear
    for (int k = 0; k < attempts; k++) void'(env.plan_trigger(3600 + 100 * k));
    env.evaluate();
    env.lines[4].exp_flags[FlagTruncated] = 1'b1;
    env.lines[4].check_data = 1'b1;
    if (env.lines[0].exp_flags != 0 || env.lines[2].exp_flags != 0 || env.lines[22].exp_flags != 0)
      nbf_log::error("regs_irq_sources: clean lines planned with flags");
    if (env.lines[1].exp_flags[FlagTableCrc] !== 1'b1 || env.lines[23].exp_flags[FlagTableCrc] !== 1'b1)
      nbf_log::error("regs_irq_sources: corrupted tables not planned as CRC errors");
    for (int k = 5; k < 22; k++)
      if (env.lines[k].exp_flags != 16'((1 << FlagAborted) | (1 << FlagEmpty)))
        nbf_log::error($sformatf("regs_irq_sources: line %0d not planned empty", k));
    fork
      watch_eol();
      irq_checks(attempts);
    join_none
    env.run(1'b0);
    wait (checks_done);
  endtask

  // A table whose CRC word no longer matches
  function void corrupt_table(nbf_frame f, int index);
    bit [63:0] words[$];
    env.model.encode(f.tables[index], words);
    words[$] ^= 64'h1;
    env.mem.load(f.base + f.stride * 32'(index), words);
  endfunction

  task expect_status(int index, bit [6:0] expected, bit [6:0] mask, string what);
    env.adc.wait_index(index);
    expect_value(RegIrqStatus, 32'(expected), 32'(mask), what);
    expect_irq_pin(what);
    env.apb.write(RegIrqStatus, 32'h7F);
    expect_value(RegIrqStatus, 32'h0, 32'h7F, {what, ", cleared"});
  endtask

  task irq_checks(int attempts);
    bit [31:0] value;

    // Nothing before the first end-of-line beat
    env.adc.wait_index(300);
    expect_value(RegIrqStatus, 32'h0, '1, "IRQ_STATUS before any line");
    if (env.apb_vif.irq !== 1'b0) nbf_log::error("irq_o high before any line");

    // One source at a time. A line retired by the watchdog may also count as a table error.
    expect_status(680, 7'h01, 7'h7F, "clean line");
    expect_status(1280, 7'h07, 7'h7F, "CRC error line");
    expect_status(1960, 7'h0B, 7'h7B, "watchdog retirement");

    // Strobes and enables on a set bit
    env.adc.wait_index(2740);
    expect_value(RegIrqStatus, 32'h13, 32'h7F, "truncated line");
    env.apb.write(RegIrqStatus, 32'h7F, 4'b0000);
    expect_value(RegIrqStatus, 32'h13, 32'h7F, "W1C without strobes");
    env.apb.write(RegIrqStatus, 32'h01);
    expect_value(RegIrqStatus, 32'h12, 32'h7F, "W1C of LINE_DONE only");
    for (int k = 0; k < 7; k++) begin
      env.apb.write(RegIrqEnable, 32'(1 << k));
      expect_irq_pin($sformatf("IRQ_ENABLE bit %0d alone", k));
    end
    env.apb.write(RegIrqEnable, 32'h0);
    expect_irq_pin("IRQ_ENABLE zero");
    env.apb.write(RegIrqEnable, 32'h7F);
    env.apb.write(RegIrqStatus, 32'h7F);
    expect_value(RegIrqStatus, 32'h0, 32'h7F, "truncated line, cleared");
    expect_irq_pin("all cleared");
    env.apb.write(RegCounterClear, 32'h2);

    // More than 16 damaged lines
    expect_status(3540, 7'h23, 7'h7F, "log overflow");

    // COUNTER_SAT needs a counter at 0xFFFFFFFF, which takes far longer than a simulation
    expect_value(RegIrqStatus, 32'h0, 32'h40, "COUNTER_SAT");

    for (int k = 0; k < attempts; k++) same_cycle_clear(3600 + 100 * k + Lag - Gap, k);
    env.sink.stall_first = -1;
    env.sink.stall_last  = -2;
    report_same_cycle();
    checks_done = 1'b1;
  endtask

  // Clear against a held end-of-line beat
  int offsets[$];
  bit kept[$];

  task same_cycle_clear(int swap, int attempt);
    virtual nbf_axis_if axis = env.sink.vif;
    longint clear_cycle;
    int seen = eol_cycle.size();
    bit [31:0] value;

    env.adc.wait_index(swap - 30);
    env.sink.stall_first = 0;
    env.sink.stall_last  = 1 << 30;
    do @(axis.cb); while (!(axis.cb.tvalid === 1'b1 && axis.cb.tlast === 1'b1));
    env.apb.write(RegIrqStatus, 32'h01);
    expect_value(RegIrqStatus, 32'h0, 32'h01, "LINE_DONE before a held beat");

    // The sink lets go at a sample period boundary, so every attempt shifts the clear by one cycle
    @(env.ctl.cb);
    env.sink.stall_last = env.adc.index() + 1;
    repeat (attempt) @(env.ctl.cb);
    env.apb.write(RegIrqStatus, 32'h01);
    clear_cycle = now();
    repeat (8) @(env.ctl.cb);
    if (eol_cycle.size() != seen + 1) begin
      nbf_log::error($sformatf(
                     "same-cycle clear %0d: %0d end-of-line beats", attempt, eol_cycle.size() - seen
                     ));
      return;
    end
    env.apb.read(RegIrqStatus, value);
    offsets.push_back(int'(clear_cycle - eol_cycle[$]));
    kept.push_back(value[0]);
    env.sink.stall_first = -1;
    env.sink.stall_last  = -2;
  endtask

  // A clear at or before the beat must leave LINE_DONE set, one well after it must not
  function void report_same_cycle();
    bit aligned = 1'b0;
    foreach (offsets[k]) begin
      nbf_log::info(
          $sformatf(
          "clear %0d cycles after the end-of-line beat, LINE_DONE %0b", offsets[k], kept[k]));
      if (offsets[k] == 0) aligned = 1'b1;
      if (offsets[k] <= 0 && !kept[k])
        nbf_log::error(
            $sformatf(
            "LINE_DONE cleared by a write %0d cycles after its end-of-line beat", offsets[k]));
      if (offsets[k] >= 4 && kept[k])
        nbf_log::error(
            $sformatf(
            "LINE_DONE still set after a clear %0d cycles after its end-of-line beat", offsets[k]));
    end
    if (!aligned) nbf_log::error("no clear landed in the cycle of an end-of-line beat");
  endfunction

  // Error log and counters
  task regs_log_counters();
    int len = 64;
    nbf_frame f;
    if (!require(16, 2)) return;
    f = new_frame(1, 1'b0, 0, 16, len);
    for (int k = 0; k < 28; k++) f.tables.push_back(random_table(f, 2));
    env.mem.latency = 16;
    setup(f, 3600);
    env.stim.fill_noise(rng, 6000);
    corrupt_table(f, 1);

    // Clean, bad CRC, 17 empty, aborted, clean
    void'(env.plan_trigger(40));
    void'(env.plan_trigger(700));
    for (int k = 0; k < 18; k++) void'(env.plan_trigger(1300 + k));
    void'(env.plan_trigger(1317 + 70));

    // Three more empty lines after the log was read out, then a clean one
    for (int k = 0; k < 4; k++) void'(env.plan_trigger(2300 + k));
    env.evaluate();
    if (env.lines[0].exp_flags != 0 || env.lines[20].exp_flags != 0 || env.lines[24].exp_flags != 0)
      nbf_log::error("regs_log_counters: clean lines planned with flags");
    if (env.lines[19].exp_flags != 16'(1 << FlagAborted))
      nbf_log::error("regs_log_counters: line 19 not planned aborted");
    fork
      watch_eol();
      log_checks();
    join_none
    env.run(1'b0);
    wait (checks_done);
    check_counters("end of test");
  endtask

  // The counters saturate at 0xFFFFFFFF, which a simulation cannot reach, so saturation is
  // not tested
  task check_counters(string what);
    int count[NumCounters];
    foreach (eol_word[k]) begin
      bit [15:0] flags = eol_word[k][47:32];
      count[0]++;
      if (flags != 0) count[1]++;
      for (int b = 0; b < 13; b++) if (flags[b]) count[2+b]++;
    end
    for (int k = 0; k < NumCounters; k++)
      expect_value(12'(RegCntBase + 4 * k), 32'(count[k]), '1, {what, " counter"});
  endtask

  task log_checks();
    bit [31:0] entry;
    bit [31:0] status;
    int damaged[$];

    // The first 16 damaged lines in order, then the overflow
    env.adc.wait_index(2200);
    foreach (eol_word[k]) if (eol_word[k][47:32] != 0) damaged.push_back(k);
    if (damaged.size() != 19)
      nbf_log::error($sformatf("log: %0d damaged lines seen, 19 planned", damaged.size()));
    check_counters("after 21 lines");
    expect_value(RegErrLogStatus, {16'd3, 7'd0, 1'b1, 3'd0, 5'd16}, 32'hFFFF_011F,
                 "ERRLOG_STATUS full");
    for (int k = 0; k < 16; k++) begin
      bit [63:0] word = k < damaged.size() ? eol_word[damaged[k]] : '0;
      env.apb.read(RegErrLogPop, entry);
      if (entry !== {1'b1, 2'b00, word[44:32], word[15:0]})
        nbf_log::error($sformatf(
                       "log entry %0d reads 0x%08h, end-of-line beat 0x%016h", k, entry, word));
      if (k == 7)
        expect_value(RegErrLogStatus, {16'd3, 7'd0, 1'b1, 3'd0, 5'd8}, 32'hFFFF_011F,
                     "ERRLOG_STATUS half read");
    end
    env.apb.read(RegErrLogPop, entry);
    if (entry[31]) nbf_log::error($sformatf("log reads 0x%08h after 16 pops", entry));
    expect_value(RegErrLogStatus, {16'd3, 7'd0, 1'b1, 3'd0, 5'd0}, 32'hFFFF_011F,
                 "ERRLOG_STATUS read out");

    // Clears with and without their strobes
    env.adc.wait_index(2300 + 3 + Lag + 64 + 80);
    check_counters("after 25 lines");
    expect_value(RegErrLogStatus, {16'd3, 7'd0, 1'b1, 3'd0, 5'd3}, 32'hFFFF_011F,
                 "ERRLOG_STATUS after three more");
    env.apb.write(RegCounterClear, 32'h3, 4'b0000);
    check_counters("after a clear without strobes");
    expect_value(RegErrLogStatus, {16'd3, 7'd0, 1'b1, 3'd0, 5'd3}, 32'hFFFF_011F,
                 "ERRLOG_STATUS after a clear without strobes");
    env.apb.write(RegCounterClear, 32'h1);
    for (int k = 0; k < NumCounters; k++)
      expect_value(12'(RegCntBase + 4 * k), 32'h0, '1, "counter after COUNTER_CLEAR bit 0");
    expect_value(RegErrLogStatus, {16'd3, 7'd0, 1'b1, 3'd0, 5'd3}, 32'hFFFF_011F,
                 "ERRLOG_STATUS after COUNTER_CLEAR bit 0");
    env.apb.write(RegCounterClear, 32'h2);
    expect_value(RegErrLogStatus, 32'h0, '1, "ERRLOG_STATUS after COUNTER_CLEAR bit 1");
    env.apb.read(RegErrLogPop, entry);
    if (entry[31]) nbf_log::error($sformatf("log reads 0x%08h after COUNTER_CLEAR bit 1", entry));
    eol_word.delete();
    eol_cycle.delete();
    checks_done = 1'b1;
  endtask

  // Shadow registers and what each swap takes
  task regs_shadow_timing();
    int len_a = 100;
    int len_b = 80;
    int spacing = 180;
    int w0[6];
    nbf_frame a;
    nbf_frame b;
    if (!require(16, 2)) return;
    a = new_frame(1, 1'b0, 0, 16, len_a);
    for (int k = 0; k < 2; k++) a.tables.push_back(random_table(a, 6));
    b = new_frame(0, 1'b0, 0, 16, len_b);
    for (int k = 0; k < 3; k++) b.tables.push_back(random_table(b, 6));
    env.mem.latency = 32;
    setup(a, 2400);
    env.place_frame(b);
    env.stim.fill_noise(rng, 3000);
    foreach (w0[k]) w0[k] = 40 + spacing * k;

    // Frame B written at once but committed only after line 1 was triggered
    void'(env.plan_trigger(w0[0]));
    env.plan_write(w0[0] + 20, RegFrameBase, b.base);
    env.plan_write(w0[0] + 20, RegFrameStride, b.stride);
    env.plan_write(w0[0] + 20, RegFrameLines, 32'(b.lines));
    env.plan_write(w0[0] + 20, RegFrameMode, env.mode_word(b));
    env.plan_write(w0[0] + 20, RegFrameLength, 32'(b.length));
    void'(env.plan_trigger(w0[1]));
    env.plan_write(w0[1] + 10, RegCtrl, 32'h3);
    env.plan_commit(b);
    void'(env.plan_trigger(w0[2]));

    // New coefficients written before line 2's swap, committed after it
    lagrange_bank(40);
    for (int k = 0; k < 64; k++)
      env.plan_write(w0[2] + 10, 12'(RegCoefBase + 4 * k), {18'd0, 14'(env.coef[k])});
    env.plan_write(w0[2] + Lag - Gap + 10, RegCtrl, 32'h9);
    void'(env.plan_trigger(w0[3]));

    // Shift and channel enables changed while lines 3 and 4 run
    env.out_shift = 5;
    env.ch_enable = ~64'h9;
    env.plan_write(w0[3] + Lag - Gap + 10, RegOutShift, 32'd5);
    env.plan_write(w0[3] + Lag - Gap + 10, RegChEnableLo, env.ch_enable[31:0]);
    void'(env.plan_trigger(w0[4]));
    env.out_shift = 3;
    env.ch_enable = '1;
    env.plan_write(w0[4] + Lag - Gap + 10, RegOutShift, 32'd3);
    env.plan_write(w0[4] + Lag - Gap + 10, RegChEnableLo, 32'hFFFF_FFFF);
    void'(env.plan_trigger(w0[5]));
    env.evaluate();
    env.expect_clean();
    if (env.lines[1].table_addr != a.base + a.stride || env.lines[2].table_addr != b.base
        || env.lines[1].num_beams() != 2 || env.lines[2].num_beams() != 1)
      nbf_log::error("regs_shadow_timing: planned frames");
    if (env.lines[4].excluded[3:0] != 4'b1001 || env.lines[5].excluded != 0)
      nbf_log::error("regs_shadow_timing: planned channel exclusions");
    fork
      shadow_checks(a, b, w0);
    join_none
    env.run(1'b0);
    wait (checks_done);
  endtask

  task shadow_checks(nbf_frame a, nbf_frame b, int w0[6]);
    // Shadow values read back before the commit
    env.adc.wait_index(w0[0] + 60);
    expect_value(RegFrameBase, b.base, '1, "FRAME_BASE shadow");
    expect_value(RegFrameLength, 32'(b.length), 32'h7FFF, "FRAME_LENGTH shadow");
    expect_value(RegFrameMode, env.mode_word(b), 32'h007F_3F07, "FRAME_MODE shadow");

    // Coefficients pending between the commit and the next swap
    env.adc.wait_index(w0[2] + Lag - Gap + 40);
    expect_value(RegStatus, 32'h10, 32'h10, "COEF_PENDING before the swap");
    expect_value(RegCoefBase + 12'h4, {18'd0, 14'(env.coef[1])}, 32'h3FFF, "COEF shadow");
    env.adc.wait_index(w0[3] + Lag - Gap + 4);
    expect_value(RegStatus, 32'h0, 32'h10, "COEF_PENDING after the swap");
    checks_done = 1'b1;
  endtask

  // Frame commit against the fetch start that follows a swap
  longint probe_activate[$];
  longint probe_commit[$];
  longint probe_start[$];
  bit [31:0] probe_addr[$];

  task watch_probe();
    virtual nbf_probe_if probe = env.taus.vif;
    bit activate_before = 1'b0;
    forever begin
      @(probe.cb);
      if (probe.cb.activate === 1'b1 && !activate_before) probe_activate.push_back(now());
      activate_before = probe.cb.activate === 1'b1;
      if (probe.cb.commit === 1'b1) probe_commit.push_back(now());
      if (probe.cb.fetch_start === 1'b1) begin
        probe_start.push_back(now());
        probe_addr.push_back(probe.cb.fetch_addr);
      end
    end
  endtask

  task regs_commit_fetch();
    int len = 100;
    int spacing = Lag + 60;
    int delays[$] = '{16, 0, 1, 2, 3, 4, 5, 6, 7};
    int w0[$];
    nbf_frame frames[$];
    if (!require(16, 2)) return;
    for (int k = 0; k <= delays.size(); k++) begin
      nbf_frame f = new_frame(0, 1'b0, 0, 16, len);
      for (int j = 0; j < 2; j++) f.tables.push_back(random_table(f, 6));
      frames.push_back(f);
    end
    env.mem.latency = 16;
    setup(frames[0], 40 + spacing * (delays.size() + 1) + 800);
    for (int k = 1; k < frames.size(); k++) env.place_frame(frames[k]);
    env.stim.fill_noise(rng, 40 + spacing * (delays.size() + 1) + 800);

    // Line k runs on table 0 of frame k, and frame k + 1 is committed at its swap
    for (int k = 0; k <= delays.size(); k++) begin
      w0.push_back(40 + spacing * k);
      void'(env.plan_trigger(w0[k]));
      if (k == delays.size()) break;
      env.plan_write(w0[k] + 100, RegFrameBase, frames[k+1].base);
      env.plan_write(w0[k] + 100, RegFrameStride, frames[k+1].stride);
      env.plan_write(w0[k] + 100, RegFrameLines, 32'(frames[k+1].lines));
      env.plan_write(w0[k] + 100, RegFrameMode, env.mode_word(frames[k+1]));
      env.plan_write(w0[k] + 100, RegFrameLength, 32'(frames[k+1].length));
      env.plan_commit(frames[k+1]);
    end
    env.evaluate();
    env.expect_clean();
    foreach (w0[k])
      if (env.lines[k].table_addr != frames[k].base)
        nbf_log::error($sformatf("regs_commit_fetch: line %0d not planned on table 0", k));
    fork
      watch_probe();
      commit_fetch_checks(frames, w0, delays);
    join_none
    env.run(1'b0);
    wait (checks_done);
    report_commit_fetch(frames, delays);
    env.finish();
  endtask

  // The first attempt commits well after the fetch start, which gives the start's lag behind
  // the activate. The others start the write just before the swap period and move the commit by
  // one cycle each across the fetch start.
  task commit_fetch_checks(nbf_frame frames[$], int w0[$], int delays[$]);
    virtual nbf_probe_if probe = env.taus.vif;
    foreach (delays[k]) begin
      if (k == 0) begin
        env.adc.wait_index(w0[k] + Lag - Gap - 4);
        do @(probe.cb); while (probe.cb.activate !== 1'b1);
      end else begin
        env.adc.wait_index(w0[k] + Lag - Gap - 2);
      end
      repeat (delays[k]) @(probe.cb);
      env.apb.write(RegCtrl, 32'h3);
    end
    checks_done = 1'b1;
  endtask

  function longint first_after(longint times[$], longint from);
    foreach (times[k]) if (times[k] >= from) return times[k];
    return -1;
  endfunction

  function void report_commit_fetch(nbf_frame frames[$], int delays[$]);
    longint lag;
    bit aligned = 1'b0;
    if (probe_activate.size() < delays.size()) begin
      nbf_log::error($sformatf("regs_commit_fetch: %0d activates seen", probe_activate.size()));
      return;
    end
    lag = first_after(probe_start, probe_activate[0]) - probe_activate[0];
    if (lag <= 0 || lag > 8) begin
      nbf_log::error($sformatf("regs_commit_fetch: fetch start %0d cycles after the activate", lag
                     ));
      return;
    end
    foreach (delays[k]) begin
      longint activate = probe_activate[k];
      longint due = activate + lag - 1;
      longint commit = first_after(probe_commit, activate - 16);
      longint expected = commit + 2;
      bit [31:0] old_table = frames[k].base + frames[k].stride;
      bit [31:0] new_table = frames[k+1].base;
      bit new_seen = 1'b0;

      // A commit up to the due cycle leaves one fetch, of the new table 0, in the cycle after
      // the later of the two. A later commit cancels the fetch of table 1 and starts table 0.
      if (commit < due) expected = due + 1;
      foreach (probe_start[j]) begin
        longint at = probe_start[j];
        if (at < activate || at > commit + 40) continue;
        if (at == commit + 1)
          nbf_log::error($sformatf("attempt %0d: a fetch started in the cycle of the commit", k));
        if (at == expected && probe_addr[j] == new_table) new_seen = 1'b1;
        if (commit <= due && probe_addr[j] != new_table)
          nbf_log::error($sformatf(
                         "attempt %0d: commit %0d cycles from the fetch start, fetch at 0x%08h",
                         k,
                         commit - due,
                         probe_addr[j]
                         ));
        if (commit > due && at == due + 1 && probe_addr[j] != old_table)
          nbf_log::error($sformatf(
                         "attempt %0d: fetch before the commit at 0x%08h, table 1 is at 0x%08h",
                         k,
                         probe_addr[j],
                         old_table
                         ));
      end
      nbf_log::info($sformatf(
                    "attempt %0d: commit %0d cycles after the fetch start was due, table 0 %s",
                    k,
                    commit - due,
                    new_seen ? $sformatf(
                        "fetched %0d cycles after it", expected - due
                    ) : "missing"
                    ));
      if (!new_seen)
        nbf_log::error($sformatf(
                       "attempt %0d: no fetch of table 0 of the new frame %0d cycles after the due start",
                       k,
                       expected - due
                       ));
      if (commit == due) aligned = 1'b1;
    end
    if (!aligned)
      nbf_log::error("regs_commit_fetch: no commit landed in the cycle of a fetch start");
  endfunction

  // FRAME_LINES of 0 counts as one line, so every line takes table 0. A second table lies one
  // stride on, so a line that stepped to it would fail the data compare.
  task frame_lines_zero();
    int len = 100;
    int spacing = 180;
    nbf_frame f;
    if (!require(16, 2)) return;
    f = new_frame(1, 1'b0, 0, 16, len);
    for (int k = 0; k < 2; k++) f.tables.push_back(random_table(f, 6));
    env.mem.latency = 32;
    env.stim = new(1800);
    env.place_frame(f);
    f.lines = 0;
    env.write_common();
    env.write_frame(f);
    env.write_ctrl(1);
    env.plan_commit(f);
    env.enable_and_lock();
    env.stim.fill_noise(rng, 3000);

    for (int k = 0; k < 4; k++) void'(env.plan_trigger(40 + spacing * k));
    foreach (env.lines[k])
      if (env.lines[k].table_addr != f.base)
        nbf_log::error(
            $sformatf(
            "frame_lines_zero: line %0d planned with table 0x%08h", k, env.lines[k].table_addr));
    go();
  endtask

endclass
