// Random fault campaign and the file stimulus of the accuracy scripts
class nbf_flow_tests_campaign extends nbf_flow_tests_findings;
  // The campaign's own record of damage, by output line number
  bit must_flag[int];
  int out_lines;
  int damaged;
  int flagged;
  int clean;
  int exact;

  function new(nbf_flow_env env);
    super.new(env);
  endfunction

  virtual task run_more(string name, output bit found);
    found = 1'b1;
    case (name)
      "fault_campaign": fault_campaign();
      "file_stim": file_stim();
      default: super.run_more(name, found);
    endcase
  endtask

  // Invalid, short and long lines, line gaps and output stalls in random frames. The
  // campaign follows the frame positions by itself to know which output line carries
  // which damage, without the model.
  task fault_campaign();
    int lines_wanted = 400;
    int frames = 0;
    int gaps_made = 0, invalid_made = 0, short_made = 0, long_made = 0;
    void'($value$plusargs("LINES=%d", lines_wanted));
    if ($test$plusargs("PLANT")) env.sb.plant_at = 3000;
    next_no = 16'(rng.range(10, 200));
    align_line();
    fork
      env.reader(400);
    join_none
    while (env.model.input_lines < lines_wanted && !env.finished) begin
      nbf_flow_cfg c = random_cfg(rng.range(1, 4), rng.range(1, 3));
      int count, pos = 0;
      bit acc = 1'b0;
      c.origin = int'(next_no);
      c.flow_length = rng.range(1, 100);
      c.flow_start = rng.range(0, 60);
      frames++;
      env.sink.ready_percent = rng.chance(40) ? 100 : rng.range(30, 95);
      if (rng.chance(40)) begin
        longint t = env.now() + rng.range(100, 2000);
        repeat (rng.range(
            1, 6
        )) begin
          int length = rng.range(1, 1500);
          env.sink.stall(t, length);
          t += length + rng.range(10, 3000);
        end
      end
      start_frames(c);
      count = rng.range(2, 3) * c.frame_size();
      for (int k = 0; k < count; k++) begin
        int missing = 0, beats, member = 0;
        bit flow = pos >= c.iq_lines;
        bit bad = 1'b0;
        bit [15:0] up = 0;
        bit [15:0] n;
        int full = c.decim * (c.flow_start + c.flow_length);
        if (k > 0 && rng.chance(6)) begin
          missing = rng.chance(85) ? rng.range(1, 2 * c.ensemble) : rng.range(20, 400);
          gaps_made++;
        end
        n = take_no(missing);
        beats = flow ? full + rng.range(0, 2 * c.decim) : rng.range(1, 500);
        if (rng.chance(8)) begin
          up = 16'(1 << rng.range(0, 15));
          invalid_made++;
        end
        if (rng.chance(6)) begin
          beats = rng.range(0, full > 0 ? full - 1 : 0);
          short_made++;
        end else if (rng.chance(1) && long_made < 2) begin
          beats = 16384 + rng.range(1, 40);
          long_made++;
        end
        bad = up != 0 || missing > 0 || beats > 16384 ||
            (flow && (beats + c.decim - 1) / c.decim < c.flow_start + c.flow_length);
        if (env.verbose)
          nbf_flow_log::info($sformatf(
                             "campaign: line %0d at %0d (%s) %0d beats of %0d, flags %04h, %0d missing%s",
                             n,
                             pos,
                             flow ? "flow" : "I/Q",
                             beats,
                             full,
                             up,
                             missing,
                             bad ? ", damaged" : ""
                             ));
        send(make_line(beats, n, up, rng.one_of(500, 8000, 20000, 32000), 0.1, 0.35 * k),
             rng.chance(20) ? rng.range(0, 80) : rng.range(0, 4));

        // Roles by the stated rules: processed in the predicted role, then moved by the gap
        if (flow) begin
          member = (pos - c.iq_lines) % c.ensemble;
          acc |= bad;
          if (member == c.ensemble - 1) begin
            if (acc) must_flag[int'(n)] = 1'b1;
            acc = 1'b0;
          end else if (missing > 0 && member + 1 + missing >= c.ensemble) begin
            acc = 1'b0;
          end
        end else if (bad) begin
          must_flag[int'(n)] = 1'b1;
        end
        pos = (pos + 1 + missing) % c.frame_size();
        if (missing > 0 && pos >= c.iq_lines && (pos - c.iq_lines) % c.ensemble != 0) acc = 1'b1;
      end
      env.wait_drained();
      env.sink.ready_percent = 100;
      stop_and_check();
    end
    tally(frames, gaps_made, invalid_made, short_made, long_made);
  endtask

  function void tally(int frames, int gaps_made, int invalid_made, int short_made, int long_made);
    foreach (env.model.lines[i]) begin
      nbf_flow_line_rec_t r = env.model.lines[i];
      bit seen = env.sb.seen_flags.exists(r.index);
      bit is_flagged = seen && (env.sb.seen_flags[r.index] != 0 || env.sb.seen_up[r.index] != 0);
      out_lines++;
      if (must_flag.exists(int'(r.number))) begin
        damaged++;
        if (is_flagged) flagged++;
        else
          nbf_flow_log::error(
              $sformatf(
              "damaged output line %0d (input line %0d) carries no flag", r.index, r.number));
      end
      if (seen && !is_flagged) begin
        clean++;
        if (!env.sb.bad_line.exists(r.index)) exact++;
      end
    end
    $display(
        "CAMPAIGN lines=%0d damaged=%0d flagged=%0d clean=%0d exact=%0d mismatches=%0d hangs=%0d dropped=%0d frames=%0d gaps=%0d invalid=%0d short=%0d long=%0d stall_cycles=%0d",
        out_lines, damaged, flagged, clean, exact, env.sb.mismatches, env.hangs,
        env.sb.extra + env.model.expected.size(), frames, gaps_made, invalid_made, short_made,
        long_made, env.sink.stall_cycles);
    env.expect_that(clean > 0 && damaged > 0, "the campaign made clean and damaged lines");
  endfunction

  // Stimulus from +STIM, output beats to +DUMP. Writes and reads wait for the
  // stream to drain, and an idle item delays the next line or access.
  task file_stim();
    string stim_path, dump_path;
    nbf_flow_stim stim = new();
    nbf_flow_src_line cur = new();
    int idle = 0;
    if (!$value$plusargs("STIM=%s", stim_path)) begin
      nbf_flow_log::error("file_stim needs +STIM=<file>");
      return;
    end
    if ($value$plusargs("DUMP=%s", dump_path)) begin
      env.sb.dump_fd = $fopen(dump_path, "w");
      if (env.sb.dump_fd == 0) nbf_flow_log::error($sformatf("cannot write %s", dump_path));
    end
    if (!stim.load(stim_path)) return;
    env.src.noise = 1'b0;
    foreach (stim.items[i]) begin
      nbf_flow_stim_item_t it = stim.items[i];
      case (it.kind)
        "D": cur.data.push_back(it.data);
        "E": begin
          cur.eol = it.data;
          cur.gap_before = idle;
          env.src.add(cur);
          cur  = new();
          idle = 0;
        end
        "I": idle += it.cycles;
        default: begin
          bit [31:0] v;
          env.wait_drained();
          env.wait_cycles(idle);
          idle = 0;
          if (it.kind == "W") begin
            env.apb.write(it.addr, it.data[31:0]);
          end else begin
            env.apb.read(it.addr, v);
            $display("READ %03h %08h", it.addr, v);
          end
        end
      endcase
    end
    env.settle();
    env.read_all();
    if (env.sb.dump_fd != 0) $fclose(env.sb.dump_fd);
    env.sb.dump_fd = 0;
  endtask
endclass
