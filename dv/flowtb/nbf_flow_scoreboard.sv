// Output beats in order against the model, register reads, pslverr and irq_o
class nbf_flow_scoreboard;
  nbf_flow_model model;

  // Beats seen at m_axis and not yet compared, because the model gives a line's
  // last beats only at its input end-of-line beat
  nbf_flow_beat_t seen[$];
  longint seen_at[$];

  longint compared;
  longint mismatches;
  longint extra;
  longint dropped_by_reset;
  int lines_done;
  bit bad_line[int];
  int mismatch_lines;

  int reads;
  int reads_exact;
  int read_mismatches;
  int access_errors;
  int irq_mismatches;
  int quiet_reads;

  // Window of the input side for register reads
  longint in_times[$];
  longint last_line_in_eol = -1;
  longint last_line_out = -1;
  longint last_out_stall;
  longint last_activity;
  bit quiet_now;

  // Output beats as seen, for the file stimulus test
  int dump_fd;

  // Block flags of every output line as seen, by model line index
  bit [15:0] seen_flags[int];
  bit [15:0] seen_up[int];

  // A planted wrong expectation, so that a campaign can show it compares
  longint plant_at = -1;
  bit planted;

  function new(nbf_flow_model model);
    this.model = model;
  endfunction

  function void activity(longint c);
    last_activity = c;
  endfunction

  function void input_taken(longint c);
    in_times.push_back(c);
    if (in_times.size() > 16) void'(in_times.pop_front());
    last_activity = c;
  endfunction

  static function string beat_text(bit [7:0] user, bit last, bit [63:0] data);
    return $sformatf("tuser %02h tlast %0d tdata %016h", user, last, data);
  endfunction

  function void output_beat(longint c, nbf_flow_beat_t b);
    if (dump_fd != 0) $fdisplay(dump_fd, "%02h %0d %016h", b.user, b.last, b.data);
    seen.push_back(b);
    seen_at.push_back(c);
    last_activity = c;
    match();
  endfunction

  // Compare while both sides have beats
  function void match();
    while (seen.size() > 0 && model.expected.size() > 0) begin
      nbf_flow_beat_t b = seen.pop_front();
      longint c = seen_at.pop_front();
      nbf_flow_out_t e = model.expected.pop_front();
      compared++;
      if (plant_at >= 0 && !planted && c >= plant_at) begin
        planted = 1'b1;
        e.data ^= 64'd1;
      end
      if (b.data !== e.data || b.user !== e.user || b.last !== e.last) begin
        mismatches++;
        if (!bad_line.exists(e.line)) mismatch_lines++;
        bad_line[e.line] = 1'b1;
        nbf_flow_log::error($sformatf(
                            "cycle %0d output line %0d: seen %s, expected %s",
                            c,
                            e.line,
                            beat_text(
                                b.user, b.last, b.data
                            ),
                            beat_text(
                                e.user, e.last, e.data
                            )
                            ));
      end
      if (e.last) begin
        seen_flags[e.line] = b.data[63:48];
        seen_up[e.line] = b.data[47:32];
        line_done(c, e.line);
      end
    end
  endfunction

  function void line_done(longint c, int index);
    foreach (model.lines[i]) begin
      if (model.lines[i].index == index) begin
        model.lines[i].out_eol = c;
        model.regs.post_line(c + 1, model.lines[i]);
        last_line_in_eol = model.lines[i].in_eol;
        last_line_out = c;
        break;
      end
    end
    lines_done++;
  endfunction

  // Beats that left before a reset must be the start of what the model expects,
  // and the rest is lost with the reset
  function void reset(longint c);
    match();
    if (seen.size() > 0) begin
      extra += seen.size();
      nbf_flow_log::error($sformatf(
                          "cycle %0d: %0d output beats before the reset that the model does not give",
                          c,
                          seen.size()
                          ));
      seen.delete();
      seen_at.delete();
    end
    dropped_by_reset += model.expected.size();
    in_times.delete();
    last_line_in_eol = -1;
    last_activity = c;
  endfunction

  // Outstanding beats at the end of a test
  function void final_check();
    match();
    if (seen.size() > 0) begin
      extra += seen.size();
      nbf_flow_log::error($sformatf(
                          "%0d output beats more than the model gives, first %s",
                          seen.size(),
                          beat_text(
                              seen[0].user, seen[0].last, seen[0].data
                          )
                          ));
    end
    if (model.expected.size() > 0) begin
      nbf_flow_log::error($sformatf(
                          "%0d expected output beats never left, first of line %0d: %s",
                          model.expected.size(),
                          model.expected[0].line,
                          beat_text(
                              model.expected[0].user, model.expected[0].last, model.expected[0].data
                          )
                          ));
    end
  endfunction

  function bit quiet(longint s);
    return s - last_activity >= 600 && seen.size() == 0 && model.expected.size() == 0 &&
        !model.line_open;
  endfunction

  // Earliest cycle whose input-side values a read in cycle s may return
  function longint window_start(longint s);
    longint lo = 0;
    if (in_times.size() >= 11) lo = in_times[in_times.size()-11] + 2;
    if (last_line_in_eol >= 0 && last_line_out <= s - 2 && last_line_in_eol + 2 > lo)
      lo = last_line_in_eol + 2;
    if (s - last_out_stall > 600 && s - 600 > lo) lo = s - 600;
    if (lo > s) lo = s;
    if (lo < s - nbf_flow_regs_model::RingSize + 2) lo = s - nbf_flow_regs_model::RingSize + 2;
    return lo;
  endfunction

  // An access phase in cycle a, with irq_o as it was in the setup cycle
  function void check_access(longint a, bit write, bit [11:0] addr, logic [31:0] rdata,
                             logic slverr, bit irq_setup);
    longint s = a - 1;
    bit want_err = model.regs.access_error(write, addr);
    nbf_flow_view_t v;
    bit [31:0] expected, in_mask, loose_mask, open_mask, diff;
    if (slverr !== want_err) begin
      access_errors++;
      nbf_flow_log::error($sformatf(
                          "cycle %0d: %s 0x%03h pslverr %b, expected %b",
                          a,
                          write ? "write" : "read",
                          addr,
                          slverr,
                          want_err
                          ));
    end
    if (write || want_err) return;
    reads++;
    if (!model.regs.view_at(s, v)) begin
      nbf_flow_log::error($sformatf("cycle %0d: no model view for the read of 0x%03h", a, addr));
      return;
    end
    expected = model.regs.value(v, addr);
    nbf_flow_regs_model::masks(addr, v.running, in_mask, loose_mask, open_mask);
    diff = rdata ^ expected;
    if ($isunknown(rdata)) diff = '1;
    diff &= ~open_mask;

    if ({addr[11:2], 2'b00} == 12'h050 && irq_setup !== |(rdata & 32'(model.regs.irq_enable))) begin
      irq_mismatches++;
      nbf_flow_log::error($sformatf(
                          "cycle %0d: irq_o %b in the setup cycle, IRQ_STATUS reads 0x%03h with enable 0x%03h",
                          s,
                          irq_setup,
                          rdata,
                          model.regs.irq_enable
                          ));
    end

    if (quiet(s)) begin
      quiet_reads++;
      if (diff != 0) read_error(a, addr, rdata, expected, "settled");
      return;
    end
    if ((diff & ~in_mask & ~loose_mask) != 0) begin
      read_error(a, addr, rdata, expected, "");
      return;
    end
    if ((diff & in_mask) != 0) begin
      longint lo = window_start(s);
      bit [31:0] groups[$];
      nbf_flow_regs_model::in_groups(addr, in_mask, groups);
      foreach (groups[g]) begin
        bit found = (diff & groups[g]) == 0;
        for (longint t = s - 1; t >= lo && !found; t--) begin
          nbf_flow_view_t w;
          if (!model.regs.view_at(t, w)) break;
          if (((rdata ^ model.regs.value(w, addr)) & groups[g]) == 0) found = 1'b1;
        end
        if (!found) begin
          read_error(a, addr, rdata, expected, $sformatf("input side from cycle %0d", lo));
          return;
        end
      end
      return;
    end
    if ((in_mask | loose_mask) == 0) reads_exact++;
  endfunction

  function void read_error(longint a, bit [11:0] addr, logic [31:0] rdata, bit [31:0] expected,
                           string how);
    read_mismatches++;
    nbf_flow_log::error($sformatf(
                        "cycle %0d: read 0x%03h gives 0x%08h, expected 0x%08h%s",
                        a,
                        addr,
                        rdata,
                        expected,
                        how == "" ? "" : {" (", how, ")"}
                        ));
  endfunction

  // Once settled, irq_o follows the model in every cycle
  function void cycle_check(longint c, logic irq, bit block_rst_n);
    nbf_flow_view_t v;
    quiet_now = block_rst_n && quiet(c);
    if (!quiet_now) return;
    if (!model.regs.view_at(c, v)) return;
    if (irq !== v.irq) begin
      irq_mismatches++;
      if (irq_mismatches <= 3)
        nbf_flow_log::error(
            $sformatf("cycle %0d: irq_o %b with the block settled, expected %b", c, irq, v.irq));
    end
  endfunction

  function void summary();
    nbf_flow_log::info($sformatf(
                       "scoreboard: %0d beats compared, %0d mismatches in %0d lines, %0d extra, %0d lost by reset, %0d lines, %0d reads (%0d settled), %0d read mismatches, %0d pslverr mismatches, %0d irq mismatches",
                       compared,
                       mismatches,
                       mismatch_lines,
                       extra,
                       dropped_by_reset,
                       lines_done,
                       reads,
                       quiet_reads,
                       read_mismatches,
                       access_errors,
                       irq_mismatches
                       ));
  endfunction
endclass
