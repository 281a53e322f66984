// Data and end-of-line beats against the model, in line order
class nbf_scoreboard;
  nbf_line lines[$];
  int head;
  int data_beats;
  int eol_beats;
  int compared;
  longint base;
  bit deadline_reported;
  int merged_runs;

  function void load(nbf_line expected[$]);
    lines = expected;
    head  = 0;
  endfunction

  function bit done();
    return head >= lines.size();
  endfunction

  function void mismatch(nbf_line ln, int n, int b, int expected, int seen);
    nbf_log::error($sformatf(
                   "MISMATCH test=%s seed=%0d line=%0d index=%0d beam=%0d expected=%0d seen=%0d",
                   nbf_log::test,
                   nbf_log::seed,
                   ln.line_no,
                   n,
                   b,
                   expected,
                   seen
                   ));
  endfunction

  // A data beat picks a valid expectation, and an end-of-line beat first the one whose flags
  // it carries
  function bit takes_alt(nbf_line ln, bit [63:0] data, bit last);
    bit [15:0] flags = data[47:32];
    if (!last) return !ln.valid && ln.alt.valid;
    return ((flags ^ ln.exp_flags) & ~ln.dont_care) != 0
        && ((flags ^ ln.alt.exp_flags) & ~ln.alt.dont_care) == 0;
  endfunction

  function void put(bit [63:0] data, bit [7:0] user, bit last);
    nbf_line ln;
    if (head >= lines.size()) begin
      nbf_log::error(
          $sformatf(
          "extra %s beat 0x%016h after the last expected line", last ? "end-of-line" : "data", data
          ));
      return;
    end
    ln = lines[head];
    if (ln.alt != null && ln.beats_seen == 0 && takes_alt(ln, data, last)) begin
      lines[head] = ln.alt;
      ln = ln.alt;
    end

    if (!last) begin
      int n = ln.beats_seen;
      data_beats++;
      ln.beats_seen++;
      ln.seen_data.push_back(data);
      if (!ln.valid) begin
        ln.mismatches++;
        nbf_log::error($sformatf(
                       "line %0d: data beat on a line expected invalid (flags 0x%04h)",
                       ln.line_no,
                       ln.exp_flags
                       ));
        return;
      end
      if (n >= ln.len_eff) begin
        ln.mismatches++;
        nbf_log::error($sformatf(
                       "line %0d: data beat %0d past the length %0d", ln.line_no, n, ln.len_eff));
        return;
      end
      if (!ln.check_data) return;
      compared++;
      for (int b = 0; b < 4; b++) begin
        if (data[16*b+:16] != ln.exp_data[n][16*b+:16]) begin
          ln.mismatches++;
          mismatch(ln, n, b, int'(shortint'(ln.exp_data[n][16*b+:16])),
                   int'(shortint'(data[16*b+:16])));
        end
      end
      if (user != ln.exp_user[n]) begin
        ln.mismatches++;
        nbf_log::error($sformatf(
                       "MISMATCH test=%s seed=%0d line=%0d index=%0d tuser expected=0x%02h seen=0x%02h",
                       nbf_log::test,
                       nbf_log::seed,
                       ln.line_no,
                       n,
                       ln.exp_user[n],
                       user
                       ));
      end
    end else begin
      int line_no = int'(data[15:0]);
      int delivered = int'(data[30:16]);
      bit [15:0] flags = data[47:32];
      bit [15:0] diff = (flags ^ ln.exp_flags) & ~ln.dont_care;
      eol_beats++;
      ln.eol_seen   = 1'b1;
      ln.seen_flags = flags;
      if (line_no != (ln.line_no & 'hFFFF)) begin
        ln.mismatches++;
        nbf_log::error($sformatf("end-of-line for line %0d, expected line %0d", line_no, ln.line_no
                       ));
      end
      if (delivered != ln.beats_seen) begin
        ln.mismatches++;
        nbf_log::error($sformatf(
                       "line %0d: end-of-line reports %0d beats delivered, %0d seen",
                       ln.line_no,
                       delivered,
                       ln.beats_seen
                       ));
      end
      if (diff != 0 && !ln.merge_ok) begin
        ln.mismatches++;
        nbf_log::error($sformatf(
                       "line %0d: flags 0x%04h, expected 0x%04h (don't care 0x%04h)",
                       ln.line_no,
                       flags,
                       ln.exp_flags,
                       ln.dont_care
                       ));
      end
      if (ln.valid && !flags[FlagTruncated] && ln.beats_seen != ln.len_eff) begin
        ln.mismatches++;
        nbf_log::error(
            $sformatf(
            "line %0d: %0d data beats, expected %0d", ln.line_no, ln.beats_seen, ln.len_eff));
      end
      head++;
    end
  endfunction

  // A merged record gives each of its lines the OR of their flags and 0 beats delivered, so
  // lines that may merge are checked in runs of equal end-of-line words. Every line of a run
  // must carry its own flags, and no flag may appear that no line of the run can have.
  function void check_merged();
    int j = 0;
    while (j < lines.size()) begin
      int last = j;
      bit [15:0] allowed = '0;
      if (!lines[j].merge_ok || !lines[j].eol_seen) begin
        j++;
        continue;
      end
      while (last + 1 < lines.size() && lines[j].beats_seen == 0 && lines[last+1].merge_ok
             && lines[last+1].eol_seen && lines[last+1].beats_seen == 0
             && lines[last+1].seen_flags == lines[j].seen_flags)
      last++;
      for (int k = j; k <= last; k++) allowed |= lines[k].exp_flags | lines[k].dont_care;
      if (last > j) begin
        merged_runs++;
        nbf_log::info($sformatf(
                      "scoreboard: lines %0d to %0d share flags 0x%04h and report no beats",
                      lines[j].line_no,
                      lines[last].line_no,
                      lines[j].seen_flags
                      ));
      end
      for (int k = j; k <= last; k++) begin
        nbf_line ln = lines[k];
        bit [15:0] missing = ln.exp_flags & ~ln.dont_care & ~ln.seen_flags;
        bit [15:0] extra = last == j ? ln.seen_flags & ~ln.exp_flags & ~ln.dont_care :
            ln.seen_flags & ~allowed;
        if (missing != 0 || extra != 0) begin
          ln.mismatches++;
          nbf_log::error($sformatf(
                         "line %0d: flags 0x%04h, expected 0x%04h (don't care 0x%04h, run of lines %0d to %0d allows 0x%04h)",
                         ln.line_no,
                         ln.seen_flags,
                         ln.exp_flags,
                         ln.dont_care,
                         lines[j].line_no,
                         lines[last].line_no,
                         allowed
                         ));
        end
        if (ln.valid && last == j && ln.seen_flags[FlagTruncated] && ln.beats_seen >= ln.len_eff) begin
          ln.mismatches++;
          nbf_log::error($sformatf(
                         "line %0d: TRUNCATED with all %0d beats delivered", ln.line_no, ln.len_eff
                         ));
        end
      end
      j = last + 1;
    end
  endfunction

  // Every trigger gets its end-of-line beat within its bound
  function void check_deadline(longint cycle, longint stalls);
    if (deadline_reported || head >= lines.size()) return;
    if (cycle > base + 2 * longint'(lines[head].deadline) + stalls) begin
      deadline_reported = 1'b1;
      nbf_log::error($sformatf(
                     "line %0d (trigger at index %0d): no end-of-line by index %0d",
                     lines[head].line_no,
                     lines[head].w0,
                     lines[head].deadline
                     ));
    end
  endfunction

  // Counts of a fault campaign run, one line for the runner to parse
  function void summary(int hangs);
    int damaged = 0;
    int flagged = 0;
    int clean = 0;
    int exact = 0;
    int checked = 0;
    int mismatches = 0;
    int lost = 0;
    int per_flag[13];
    string text;
    foreach (per_flag[f]) per_flag[f] = 0;
    foreach (lines[j]) begin
      nbf_line ln = lines[j];
      bit flags_right = ln.eol_seen && ((ln.seen_flags ^ ln.exp_flags) & ~ln.dont_care) == 0;
      mismatches += ln.mismatches;
      if (!ln.eol_seen) lost++;
      if (ln.check_data) checked++;
      if (ln.exp_flags != 0) begin
        damaged++;
        if (flags_right && ln.seen_flags != 0) flagged++;
      end else begin
        clean++;
        if (flags_right && ln.mismatches == 0 && ln.beats_seen == ln.len_eff) exact++;
      end
      for (int f = 0; f < 13; f++) if (ln.exp_flags[f]) per_flag[f]++;
    end
    $display(
        "CAMPAIGN test=%s seed=%0d lines=%0d damaged=%0d flagged=%0d clean=%0d exact=%0d checked=%0d beats=%0d mismatches=%0d hangs=%0d late=%0d lost=%0d",
        nbf_log::test, nbf_log::seed, lines.size(), damaged, flagged, clean, exact, checked,
        compared, mismatches, hangs, int'(deadline_reported), lost);
    text = $sformatf("FLAGS test=%s seed=%0d", nbf_log::test, nbf_log::seed);
    foreach (per_flag[f]) text = {text, $sformatf(" %0d", per_flag[f])};
    $display("%s", text);
  endfunction

  function void final_check();
    for (int j = head; j < lines.size(); j++) begin
      nbf_log::error($sformatf(
                     "line %0d (trigger at index %0d): no end-of-line, %0d data beats seen",
                     lines[j].line_no,
                     lines[j].w0,
                     lines[j].beats_seen
                     ));
      if (j - head > 8) break;
    end
    nbf_log::info($sformatf(
                  "scoreboard: %0d lines, %0d data beats (%0d compared), %0d end-of-line beats",
                  lines.size(),
                  data_beats,
                  compared,
                  eol_beats
                  ));
  endfunction
endclass
