// Nagoya-BF reference model
class nbf_model;
  int org;
  int nper;
  int total;
  shortint written[];
  byte events[];
  int recip[65];
  bit [31:0] crc_table[256];
  // Flags that still leave a valid line's data checked. TX_SKIPPED always does, because a line
  // with the skip qualifier is processed as usual.
  bit [15:0] exact_flags = '0;
  // Plan indices at which the ingest locks again after ENABLE is set
  int relocks[$];

  localparam byte EventSat = 8'h01;
  localparam byte EventMisaligned = 8'h02;
  localparam byte EventStuck = 8'h04;

  function new();
    bit [31:0] r;
    recip[0] = 0;
    for (int k = 1; k <= 64; k++) recip[k] = (131072 + k) / (2 * k);
    for (int v = 0; v < 256; v++) begin
      r = 32'(v);
      for (int k = 0; k < 8; k++) r = r[0] ? (r >> 1) ^ 32'hEDB8_8320 : r >> 1;
      crc_table[v] = r;
    end
  endfunction

  // CRC-32 as zlib computes it, over the bytes of words 0 .. count-1
  function bit [31:0] crc32(const ref bit [63:0] words[$], input int count);
    bit [31:0] crc;
    crc = 32'hFFFF_FFFF;
    for (int j = 0; j < count; j++) begin
      for (int k = 0; k < 8; k++) crc = crc_table[crc[7:0]^words[j][8*k+:8]] ^ (crc >> 8);
    end
    return ~crc;
  endfunction

  static function int signed14(bit [13:0] value);
    return int'(signed'(value));
  endfunction

  // Table encoder
  function void encode(nbf_table_spec t, ref bit [63:0] words[$]);
    int stored_beams = t.stored_beams();
    int stored_width = t.stored_width();
    int bnd_words = (t.segs + 3) / 4;
    bit [63:0] w;
    bit [127:0] pair;

    words.delete();
    w = '0;
    w[15:0] = TableTag;
    w[17:16] = 2'(t.beams_log2);
    w[18] = t.half;
    w[25:20] = 6'(t.first);
    w[32:26] = 7'(t.width);
    w[42:33] = 10'(t.segs);
    w[55:43] = 13'(t.word_count());
    words.push_back(w);

    for (int sb = 0; sb < stored_beams; sb++) begin
      // Parameters
      for (int k = 0; k < stored_width; k++) begin
        int i = t.first_stored() + k;
        w = '0;
        w[12:0] = 13'(t.tau0[sb][i]);
        w[18:16] = 3'(t.unit[sb][i]);
        w[19] = t.dir[sb][i];
        w[31:20] = 12'(t.weight[sb][i]);
        w[45:32] = 14'(t.start[sb][i]);
        words.push_back(w);
      end

      // Boundaries
      for (int q = 0; q < bnd_words; q++) begin
        w = '0;
        for (int m = 0; m < 4; m++) begin
          if (4 * q + m < t.segs) w[16*m+:14] = 14'(t.bnd[sb][4*q+m]);
        end
        words.push_back(w);
      end

      // Codes
      for (int s = 0; s < t.segs; s++) begin
        pair = '0;
        for (int i = 0; i < t.width; i++) pair[2*i+:2] = t.code[sb][s][i];
        words.push_back(pair[63:0]);
        words.push_back(pair[127:64]);
      end
    end

    words.push_back({32'd0, crc32(words, words.size())});
  endfunction

  // Parser that checks each word in arrival order and stops at the first failing beat
  function void decode(const ref bit [63:0] words[$], const ref bit [1:0] resp[$],
                       input nbf_line ln, input nbf_decoded d);
    bit [63:0] hdr = words[0];
    int hdr_beams_log2 = int'(hdr[17:16]);
    bit hdr_half = hdr[18];
    int hdr_width = int'(hdr[32:26]);
    int hdr_segs = int'(hdr[42:33]);
    int hdr_words = int'(hdr[55:43]);
    int nbeam = 1 << hdr_beams_log2;
    int stored_beams = (hdr_half && hdr_beams_log2 > 0) ? nbeam / 2 : nbeam;
    int stored_width = (hdr_half && hdr_beams_log2 == 0) ? hdr_width / 2 : hdr_width;
    int first_stored = (hdr_half && hdr_beams_log2 == 0) ? hdr_width / 2 : 0;
    int bnd_words = (hdr_segs + 3) / 4;
    int per_beam = stored_width + bnd_words + 2 * hdr_segs;
    int size = 2 + stored_beams * per_beam;
    bit header_bad;
    int count;
    int prev_bnd;
    nbf_table_spec st = new(hdr_beams_log2, hdr_half, ln.first, hdr_width, hdr_segs);

    header_bad = hdr[15:0] != 16'h4246 || hdr_beams_log2 != ln.beams_log2 || hdr_half != ln.half
                 || int'(hdr[25:20]) != ln.first || hdr_width != ln.width || hdr_segs > 512
                 || hdr_words != size;
    count = header_bad ? 1 : hdr_words;
    d.flags = '0;
    d.fail_word = -1;
    d.words = count;
    d.segs = hdr_segs;

    for (int j = 0; j < count; j++) begin
      bit [15:0] fl = '0;
      bit [63:0] w = j < words.size() ? words[j] : '0;

      if (j < resp.size() && resp[j] >= 2'b10) fl[FlagTableAxi] = 1'b1;

      if (j == 0) begin
        if (header_bad) fl[FlagTableFormat] = 1'b1;
      end else if (j == count - 1) begin
        if (w != {32'd0, crc32(words, count - 1)}) fl[FlagTableCrc] = 1'b1;
      end else begin
        int sb = (j - 1) / per_beam;
        int off = (j - 1) % per_beam;
        if (off == 0) prev_bnd = 0;
        if (off < stored_width) begin
          int i = first_stored + off;
          st.tau0[sb][i] = int'(w[12:0]);
          st.unit[sb][i] = int'(w[18:16]);
          st.dir[sb][i] = w[19];
          st.weight[sb][i] = int'(w[31:20]);
          st.start[sb][i] = int'(w[45:32]);
          if (w[18:16] < 3'd1 || w[18:16] > 3'd4 || w[12:0] > 13'(TauMax))
            fl[FlagTableFormat] = 1'b1;
        end else if (off < stored_width + bnd_words) begin
          int q = off - stored_width;
          for (int m = 0; m < 4; m++) begin
            int s = 4 * q + m;
            int v = int'(w[16*m+:14]);
            if (s < hdr_segs) begin
              st.bnd[sb][s] = v;
              if (v == 0 || v <= prev_bnd) fl[FlagTableFormat] = 1'b1;
              prev_bnd = v;
            end
          end
        end else begin
          int r = off - stored_width - bnd_words;
          int s = r / 2;
          int high = r % 2;
          for (int k = 0; k < 32; k++) begin
            int i = 32 * high + k;
            st.code[sb][s][i] = w[2*k+:2];
            if (i >= first_stored && i < hdr_width && w[2*k+:2] == 2'd3) fl[FlagTableFormat] = 1'b1;
          end
        end
      end

      if (fl != 0) begin
        d.flags = fl;
        d.fail_word = j;
        return;
      end
    end

    expand(st, ln, d);
  endfunction

  // Half-table mirror and absolute channels
  function void expand(nbf_table_spec st, nbf_line ln, nbf_decoded d);
    int nbeam = ln.num_beams();
    int a = ln.width;
    foreach (d.used[b, c]) d.used[b][c] = 1'b0;
    for (int b = 0; b < nbeam; b++) begin
      int sbeam = (ln.half && nbeam >= 2 && b >= nbeam / 2) ? nbeam - 1 - b : b;
      for (int s = 0; s < d.segs; s++) d.bnd[b][s] = st.bnd[sbeam][s];
      for (int i = 0; i < a; i++) begin
        int c = ln.first + i;
        int si = i;
        if (ln.half && (nbeam == 1 ? i < a / 2 : b >= nbeam / 2)) si = a - 1 - i;
        d.used[b][c] = 1'b1;
        d.tau0[b][c] = st.tau0[sbeam][si];
        d.unit[b][c] = st.unit[sbeam][si];
        d.dir[b][c] = st.dir[sbeam][si];
        d.weight[b][c] = st.weight[sbeam][si];
        d.start[b][c] = st.start[sbeam][si];
        for (int s = 0; s < d.segs; s++) d.code[b][s][c] = st.code[sbeam][s][si];
      end
    end
  endfunction

  // Written samples and events per channel, from the lead-in after the lock
  function void ingest(nbf_stim stim, int lead, int stuck_run);
    org = lead;
    nper = stim.nper;
    total = org + nper;
    written = new[total * NCH];
    events = new[total * NCH];
    for (int c = 0; c < NCH; c++) begin
      int prev = 0;
      int run = 0;
      for (int q = 0; q < total; q++) begin
        int i = q - org;
        bit [15:0] word = i < 0 ? 16'd0 : stim.get(i, c);
        byte mode = i < 0 ? ValidNormal : stim.vmode[i*NCH+c];
        bit misaligned = mode != ValidNormal;
        int x = misaligned ? 0 : signed14(word[13:0]);
        bit sat = !misaligned && (x == -8192 || x == 8191 || word[14]);
        if (misaligned || sat) run = 0;
        else if (q > 0 && x == prev) run++;
        else run = 0;
        prev = x;
        written[q*NCH+c] = shortint'(x);
        events[q*NCH+c] = (sat ? EventSat : 8'h00) | (misaligned ? EventMisaligned : 8'h00)
                          | ((stuck_run != 0 && run >= stuck_run) ? EventStuck : 8'h00);
      end
    end
  endfunction

  function int sample_at(int c, int index);
    int q = index + org;
    if (q < 0 || q >= total) return 0;
    return int'(written[q*NCH+c]);
  endfunction

  function byte event_at(int c, int index);
    int q = index + org;
    if (q < 0 || q >= total) return 8'h00;
    return events[q*NCH+c];
  endfunction

  // Triggers, aborts, empty lines and the health mask at each swap
  function void sequence_lines(ref nbf_line lines[$]);
    int prev_swap = -org;
    foreach (lines[j]) begin
      nbf_line ln = lines[j];
      int next_w0 = 32'h3FFF_FFFF;
      for (int k = j + 1; k < lines.size(); k++) begin
        if (!lines[k].retired) begin
          next_w0 = lines[k].w0;
          break;
        end
      end
      if (ln.retired) begin
        ln.len_eff = 0;
        continue;
      end
      ln.aborted = next_w0 < ln.w0 + ln.length + Gap;
      ln.len_eff = ln.aborted ? next_w0 - ln.w0 - Gap : ln.length;
      ln.empty   = ln.len_eff <= 0;
      if (ln.empty) begin
        ln.len_eff = 0;
        continue;
      end
      ln.swap = ln.w0 + Lag - Gap;

      // The specification does not say whether the first swap after a new lock counts channel
      // events from the previous swap or from the lock, so a plan must leave none between them
      foreach (relocks[r]) begin
        if (relocks[r] <= prev_swap || relocks[r] > ln.swap) continue;
        for (int c = 0; c < NCH; c++) begin
          for (int p = prev_swap; p < relocks[r]; p++) begin
            if ((event_at(c, p) & (EventStuck | EventMisaligned)) != 0) begin
              nbf_log::error($sformatf(
                             "plan: channel %0d event at %0d, between the swap at %0d and a new lock",
                             c,
                             p,
                             prev_swap
                             ));
              break;
            end
          end
        end
      end
      ln.excluded = '0;
      for (int c = 0; c < NCH; c++) begin
        bit hit = !ln.ch_enable[c];
        for (int p = prev_swap; p < ln.swap && !hit; p++) begin
          if ((event_at(c, p) & (EventStuck | EventMisaligned)) != 0) hit = 1'b1;
        end
        ln.excluded[c] = hit;
      end
      prev_swap = ln.swap;
    end
  endfunction

  // Expected flags, beats and lane delays of one line
  function void evaluate(nbf_line ln, nbf_decoded d);
    bit [15:0] flags = '0;
    ln.exp_data.delete();
    ln.exp_user.delete();
    ln.table_seen = d;
    ln.valid = 1'b0;
    ln.tau_trace = new[0];

    // The skip qualifier of the trigger marks its own line, empty or not. A retired line has no
    // trigger.
    if (!ln.retired && ln.tx_skipped) flags[FlagTxSkipped] = 1'b1;

    if (ln.retired) begin
      flags[FlagMissingTrigger]  = 1'b1;
      ln.dont_care[FlagNotReady] = 1'b1;
      // Without a planned rejection the fetch may still run at the retirement
      if (ln.table_rejected) flags |= d.flags;
      else ln.dont_care |= d.flags;
      if (ln.table_rejected && d.flags == 0)
        nbf_log::error(
            $sformatf(
            "plan: line %0d is retired after a rejection, but its table is good", ln.line_no));
      ln.exp_flags  = flags;
      ln.check_data = 1'b0;
      return;
    end

    if (ln.empty) begin
      flags[FlagAborted] = 1'b1;
      flags[FlagEmpty] = 1'b1;
      ln.exp_flags = flags;
      ln.check_data = 1'b0;
      return;
    end

    if (d.flags != 0) begin
      flags |= d.flags;
      ln.dont_care[FlagNotReady] = 1'b1;
    end
    if (ln.table_not_ready) flags[FlagNotReady] = 1'b1;
    ln.valid = (flags & InvalidFlags) == 0;

    // An invalid line has no output to cut
    if (ln.aborted && ln.valid) flags[FlagAborted] = 1'b1;
    ln.window_end = ln.valid ? ln.w0 + ln.len_eff - 1 + Lag : ln.swap;

    // Channel events in the window
    for (int c = ln.first; c < ln.first + ln.width; c++) begin
      for (int p = ln.w0; p <= ln.window_end; p++) begin
        byte e = event_at(c, p);
        if ((e & EventSat) != 0) flags[FlagChannelSat] = 1'b1;
        if ((e & (EventStuck | EventMisaligned)) != 0) flags[FlagChannelFault] = 1'b1;
      end
    end

    if (ln.valid) datapath(ln, d, flags);
    ln.exp_flags  = flags;
    ln.check_data = ln.valid && (flags & ~exact_flags & ~16'(1 << FlagTxSkipped)) == 0;
  endfunction

  // Retired lines that follow one line share a single set of table flags, the ones they all
  // have. A run is exact when its flags agree, otherwise each line may lose its own.
  function void share_retired_flags(ref nbf_line lines[$]);
    int first = 0;
    while (first < lines.size()) begin
      int last = first;
      bit agree = 1'b1;
      if (!lines[first].retired) begin
        first++;
        continue;
      end
      while (last + 1 < lines.size() && lines[last+1].retired) last++;
      for (int k = first; k <= last; k++) begin
        if (table_known(lines[k]) != 1'b1 || table_errors(lines[k]) != table_errors(lines[first]))
          agree = 1'b0;
      end
      if (!agree) begin
        for (int k = first; k <= last; k++) begin
          lines[k].dont_care |= table_errors(lines[k]);
          lines[k].exp_flags &= ~table_errors(lines[k]);
        end
      end
      first = last + 1;
    end
  endfunction

  // Lines made empty one after the other behind one line share one TX_SKIPPED in the line queue,
  // set when any of their triggers had the qualifier. A line with the qualifier always reports
  // it, and in a row of empty lines where only some had it the others may report it too.
  function void share_empty_skips(ref nbf_line lines[$]);
    int first = 0;
    while (first < lines.size()) begin
      int last = first;
      bit any = 1'b0;
      if (!lines[first].empty || lines[first].retired) begin
        first++;
        continue;
      end
      while (last + 1 < lines.size() && lines[last+1].empty && !lines[last+1].retired) last++;
      for (int k = first; k <= last; k++) any |= lines[k].tx_skipped;
      if (any) begin
        for (int k = first; k <= last; k++) begin
          if (!lines[k].tx_skipped) lines[k].dont_care[FlagTxSkipped] = 1'b1;
        end
      end
      first = last + 1;
    end
  endfunction

  function bit table_known(nbf_line ln);
    return ln.table_rejected || ln.table_seen.flags == 0;
  endfunction

  function bit [15:0] table_errors(nbf_line ln);
    return ln.table_seen.flags & 16'((1 << FlagTableCrc) | (1 << FlagTableAxi) | (1 << FlagTableFormat));
  endfunction

  function void datapath(nbf_line ln, nbf_decoded d, ref bit [15:0] flags);
    int nbeam = ln.num_beams();
    int tau[4][64];
    int seg[4];
    int h[16][4];
    int len = ln.len_eff;

    for (int k = 0; k < 64; k++) h[k/4][k%4] = signed14(14'(ln.coef[k]));
    ln.tau_trace = new[NBEAM * NCH * len];
    for (int b = 0; b < nbeam; b++) begin
      seg[b] = 0;
      for (int c = ln.first; c < ln.first + ln.width; c++) tau[b][c] = d.tau0[b][c];
    end

    for (int n = 0; n < len; n++) begin
      bit [63:0] beat = '0;
      bit beat_sat = 1'b0;
      bit beat_noch = 1'b0;

      // Stair-step delays
      for (int b = 0; b < nbeam; b++) begin
        if (n > 0 && seg[b] < d.segs && d.bnd[b][seg[b]] == n) begin
          for (int c = ln.first; c < ln.first + ln.width; c++) begin
            int step = int'(d.code[b][seg[b]][c]) * d.unit[b][c];
            int next = d.dir[b][c] ? tau[b][c] - step : tau[b][c] + step;
            if (next < 0 || next > TauMax) flags[FlagDelayClamped] = 1'b1;
            tau[b][c] = next < 0 ? 0 : next > TauMax ? TauMax : next;
          end
          seg[b]++;
        end
        for (int c = ln.first; c < ln.first + ln.width; c++) begin
          ln.tau_trace[(b*NCH+c)*len+n] = shortint'(tau[b][c]);
        end
      end

      // Interpolate, weight and sum
      for (int b = 0; b < nbeam; b++) begin
        int active = 0;
        int included = 0;
        longint sum = 0;
        longint value;
        for (int c = ln.first; c < ln.first + ln.width; c++) begin
          int k;
          int phase;
          int acc;
          int y;
          if (n < d.start[b][c]) continue;
          active++;
          if (ln.excluded[c]) continue;
          included++;
          k = ln.w0 + n + tau[b][c] / 16;
          phase = tau[b][c] % 16;
          acc = 0;
          for (int t = 0; t < 4; t++) acc += h[phase][t] * sample_at(c, k - 1 + t);
          y = (acc + 2048) >>> 12;
          if (y > 16383) begin
            y = 16383;
            beat_sat = 1'b1;
          end else if (y < -16384) begin
            y = -16384;
            beat_sat = 1'b1;
          end
          sum += longint'((y * d.weight[b][c] + 64) >>> 7);
        end
        if (active == 0) begin
          value = 0;
        end else if (included == 0) begin
          value = 0;
          beat_noch = 1'b1;
        end else begin
          longint gain = longint'(active) * longint'(recip[included]);
          value = (sum * gain + (longint'(1) << (19 + ln.out_shift))) >>> (20 + ln.out_shift);
          if (value > 32767) begin
            value = 32767;
            beat_sat = 1'b1;
          end else if (value < -32768) begin
            value = -32768;
            beat_sat = 1'b1;
          end
        end
        beat[16*b+:16] = 16'(value);
      end

      if (beat_sat) flags[FlagOutputSat] = 1'b1;
      if (beat_noch) flags[FlagNoChannels] = 1'b1;
      ln.exp_data.push_back(beat);
      ln.exp_user.push_back({5'd0, beat_noch, beat_sat, 1'b0});
    end
  endfunction

  function bit [63:0] eol_word(nbf_line ln);
    return {16'd0, ln.exp_flags, 1'b0, 15'(ln.valid ? ln.len_eff : 0), 16'(ln.line_no)};
  endfunction

  // Beats in the shared text format
  function void write_lines(int fd, nbf_line lines[$]);
    foreach (lines[j]) begin
      nbf_line ln = lines[j];
      foreach (ln.exp_data[n]) begin
        $fwrite(fd, "D %0d %0d", ln.line_no, n);
        for (int b = 0; b < 4; b++) $fwrite(fd, " %0d", int'(shortint'(ln.exp_data[n][16*b+:16])));
        $fwrite(fd, " %0d\n", ln.exp_user[n]);
      end
      $fwrite(fd, "E %0d %0d %04h\n", ln.line_no, ln.valid ? ln.len_eff : 0, ln.exp_flags);
    end
  endfunction
endclass
