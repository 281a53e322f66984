// Descriptor checks: format rules, CRC, error responses and rlast framing
class nbf_tx_tests_desc extends nbf_tx_tests;
  function new(nbf_tx_env env);
    super.new(env);
  endfunction

  virtual task run_more(string name, output bit found);
    found = 1'b1;
    case (name)
      "format_rules": format_rules();
      "align_odd": align_odd();
      "crc_errors": crc_errors();
      "axi_errors": axi_errors();
      "rlast_framing": rlast_framing();
      default: super.run_more(name, found);
    endcase
  endtask

  // Each record's flags against what the test meant to provoke
  function void expect_flags(bit [7:0] want[$]);
    nbf_tx_rec_t r[$] = env.model.records;
    if (r.size() != want.size()) begin
      nbf_tx_log::error($sformatf("expectation failed: %0d records, planned %0d", r.size(),
                                  want.size()));
      return;
    end
    foreach (want[j])
    if (r[j].flags != want[j])
      nbf_tx_log::error($sformatf(
                        "expectation failed: slot %0d has flags 0x%02h in the model, planned 0x%02h",
                        j, r[j].flags, want[j]));
  endfunction

  // A short descriptor that fits a 256-cycle slot
  function nbf_tx_desc small_desc(nbf_tx_frame f, int k);
    nbf_tx_desc d = good_desc(f, k, 3, 6, 60, 0);
    d.interval = 24'(d.min_interval(env.nch, f.t0_offset) + rng.range(0, 20));
    return d;
  endfunction

  task format_rules();
    bit [7:0] want[$];
    nbf_tx_frame f = new_frame(22, 1);
    f.max_on = 100;
    f.dead_time = 3;
    f.fallback = 300;
    for (int k = 0; k < f.events; k++) begin
      nbf_tx_desc d = small_desc(f, k);
      bit bad = 1'b1;
      case (k)
        1: d.tag = 16'h5855;
        2: d.index = 16'(k + f.events);
        3: d.steps = 0;
        4: d.steps = 33;
        5: d.hold[d.steps-1] = 0;
        6: d.reserved[63] = 2'b10;
        7: d.reserved[0] = 2'b01;
        8: d.word21_hi = 32'h0000_0100;
        9: d.interval = 255;
        10, 11: begin
          d.delay[0] = 13'd300;
          d.enable[0] = 1'b1;
          d.interval = 24'(d.min_interval(env.nch, 0) - (k == 10 ? 1 : 0));
          bad = k == 10;
        end
        12, 13: begin
          d.steps = 3;
          d.level[0] = 2'd1;
          d.hold[0] = 6'd50;
          d.level[1] = 2'd0;
          d.hold[1] = 6'd3;
          d.level[2] = 2'd2;
          d.hold[2] = 6'(k == 12 ? 51 : 50);
          d.interval = 24'(d.min_interval(env.nch, 0));
          bad = k == 12;
        end
        14, 15: begin
          d.steps = 4;
          d.level[0] = 2'd1;
          d.hold[0] = 6'd4;
          d.level[1] = 2'd0;
          d.hold[1] = 6'(k == 14 ? 1 : 2);
          d.level[2] = 2'd3;
          d.hold[2] = 6'd1;
          d.level[3] = 2'd2;
          d.hold[3] = 6'd4;
          bad = k == 14;
        end
        16: begin
          d.steps = 2;
          for (int i = 2; i < 32; i++) begin
            d.hold[i]  = 6'd0;
            d.level[i] = 2'd3;
          end
          bad = 1'b0;
        end
        17: begin
          d.enable[env.nch == 64 ? 63 : env.nch] = 1'b1;
          d.delay[env.nch == 64 ? 63 : env.nch] = 13'd8191;
          bad = env.nch == 64;
        end
        18: begin
          d.steps = 32;
          for (int i = 0; i < 32; i++) begin
            d.hold[i]  = 6'd2;
            d.level[i] = i % 4 == 0 ? 2'd1 : 2'd0;
          end
          d.interval = 24'(d.min_interval(env.nch, 0));
          bad = 1'b0;
        end
        19: begin
          d.interval = 24'(d.min_interval(env.nch, 0) | 1);
          bad = 1'b0;
        end
        20: begin
          d.steps = 1;
          d.hold[0] = 6'd63;
          d.level[0] = 2'd2;
          d.hold[1] = 6'd0;
          bad = 1'b0;
        end
        default: bad = 1'b0;
      endcase
      f.descs.push_back(d);
      want.push_back(bad ? 8'h08 : 8'h00);
    end
    env.run_frame(f);
    env.wait_slots(f.events);
    env.wait_quiet();

    // T0_OFFSET against the interval, in a frame of its own
    f = new_frame(3, 1);
    f.t0_offset = 300;
    f.fallback = 256;
    for (int k = 0; k < f.events; k++) begin
      nbf_tx_desc d = small_desc(f, k);
      if (k > 0) d.interval = 24'(k == 1 ? 304 : 305);
      f.descs.push_back(d);
      want.push_back(k == 1 ? 8'h08 : 8'h00);
    end
    env.run_frame(f);
    env.wait_slots(want.size());
    finish_frame();
    expect_flags(want);
  endtask

  // An odd interval fails with ALIGN and passes without it
  task align_odd();
    bit [7:0] want[$];
    for (int pass = 0; pass < 2; pass++) begin
      nbf_tx_frame f = new_frame(4, 1);
      f.align = pass == 0;
      f.fallback = 400;
      for (int k = 0; k < 4; k++) begin
        nbf_tx_desc d = small_desc(f, k);
        d.interval = 24'(300 + 2 * rng.range(0, 20) + (k % 2));
        f.descs.push_back(d);
        want.push_back(f.align && k % 2 == 1 ? 8'h08 : 8'h00);
      end
      env.run_frame(f);
      env.wait_slots(4 * (pass + 1));
      env.wait_quiet();
    end
    finish_frame();
    expect_flags(want);
  endtask

  // CRC mismatches, alone and against the lower outcomes
  task crc_errors();
    nbf_tx_frame f = new_frame(8, 1);
    bit [7:0] want[$];
    f.fallback = 300;
    for (int k = 0; k < f.events; k++) begin
      nbf_tx_desc d = small_desc(f, k);
      case (k)
        1: d.crc_xor = 32'h0000_0001;
        2: d.crc_xor = 32'h8000_0000;
        4: begin
          d.crc_xor = 32'h0001_0000;
          d.tag = 16'h0000;
        end
        6: d.crc_xor = 32'hFFFF_FFFF;
        default: ;
      endcase
      f.descs.push_back(d);
      want.push_back(k inside {1, 2, 4, 6} ? 8'h02 : 8'h00);
    end
    env.place(f);

    // A data bit flipped in memory after the CRC was computed
    env.mem.poke(f.addr(3) + 8 * 12, env.mem.peek(f.addr(3) + 8 * 12) ^ 64'h0000_0400_0000_0000);
    want[3] = 8'h02;
    env.mem.poke(f.addr(5) + 8 * 21, env.mem.peek(f.addr(5) + 8 * 21) ^ 64'h0000_0000_0001_0000);
    want[5] = 8'h02;
    env.write_settings(f);
    env.commit(f);
    env.wait_slots(f.events);
    finish_frame();
    expect_flags(want);
  endtask

  // SLVERR and DECERR on every beat position, and EXOKAY that is no error
  task axi_errors();
    nbf_tx_frame f = new_frame(24, 1);
    bit [7:0] want[$];
    f.fallback = 300;
    for (int k = 0; k < f.events; k++) begin
      nbf_tx_desc d = small_desc(f, k);
      if (k == 23) d.crc_xor = 1;
      f.descs.push_back(d);
    end
    env.place(f);
    for (int k = 0; k < 22; k++) begin
      env.mem.resp[f.addr(k)+8*k] = k % 2 == 0 ? 2'b10 : 2'b11;
      want.push_back(8'h04);
    end
    env.mem.resp[f.addr(22)+8*5] = 2'b01;
    want.push_back(8'h00);
    env.mem.resp[f.addr(23)+8*21] = 2'b10;
    want.push_back(8'h04);
    env.write_settings(f);
    env.commit(f);
    env.wait_slots(f.events);
    finish_frame();
    expect_flags(want);
  endtask

  // rlast early, missing on beat 22 and late, and a late rlast that also carries an error
  task rlast_framing();
    nbf_tx_frame f = new_frame(10, 1);
    bit [7:0] want[$];
    int last[10] = '{21, 0, 21, 10, 20, 22, 21, 30, 21, 25};
    f.fallback = 400;
    for (int k = 0; k < f.events; k++) begin
      nbf_tx_desc d = small_desc(f, k);
      if (k == 3) d.crc_xor = 1;
      f.descs.push_back(d);
    end
    env.place(f);
    foreach (last[k]) begin
      if (last[k] != 21) env.mem.last_beat[f.addr(k)] = last[k];
      want.push_back(last[k] != 21 ? 8'h08 : 8'h00);
    end
    env.mem.resp[f.addr(9)+8*24] = 2'b10;
    want[9] = 8'h04;
    env.write_settings(f);
    env.commit(f);
    env.wait_slots(f.events);
    finish_frame();
    expect_flags(want);
  endtask
endclass
