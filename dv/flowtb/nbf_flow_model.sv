// Transaction model of the block: lines, frame positions, packets, outputs and register events
class nbf_flow_model;
  localparam int MaxBeats = 16384;
  localparam int MaxDepth = 512;

  int nbeam;
  bit verbose;
  nbf_flow_regs_model regs;

  // Framer
  bit discard_to_eol;
  bit aligned;
  bit running;
  bit need_align;
  bit stop_at_eol;
  bit idle;
  int position;
  bit [15:0] last_no;
  longint last_proc_eol;

  // Line in progress
  bit line_open;
  bit line_proc;
  nbf_flow_cfg line_cfg;
  int line_pos;
  bit line_flow;
  int line_packet;
  int line_member;
  int beats_in;
  int next_out;
  bit line_sat;
  bit line_last;
  int depth_limit;
  int depths_sent;
  bit line_flow_sat;
  int mixed_i[4][$];
  int mixed_q[4][$];

  // Open packet and its ensemble memory
  bit pk_open;
  int pk_index;
  int pk_k;
  bit pk_damaged;
  bit pk_invalid;
  bit [15:0] pk_up;
  bit [15:0] pk_flags;
  int pk_depths;
  int ex1_i[4][MaxDepth];
  int ex1_q[4][MaxDepth];
  int ex2_i[4][MaxDepth];
  int ex2_q[4][MaxDepth];
  int ey1_i[4][MaxDepth];
  int ey1_q[4][MaxDepth];
  longint er0[4][MaxDepth];
  longint er1_re[4][MaxDepth];
  longint er1_im[4][MaxDepth];
  bit esat[4][MaxDepth];

  // Expected output and what the model did
  nbf_flow_out_t expected[$];
  nbf_flow_line_rec_t lines[$];
  int out_lines;
  int input_lines;
  int processed;
  int discarded;
  int gaps;
  int lost_packets;
  int flow_lines;
  int iq_lines;
  int applied_commits;
  longint last_activity;

  function new(int nbeam);
    this.nbeam = nbeam;
    nbf_flow_dsp::build();
    regs = new(nbeam);
    reset_state();
  endfunction

  function void note(string msg);
    if (verbose) nbf_flow_log::info($sformatf("model: %s", msg));
  endfunction

  function void reset_state();
    discard_to_eol = 1'b1;
    aligned = 1'b0;
    running = 1'b0;
    need_align = 1'b0;
    stop_at_eol = 1'b0;
    idle = 1'b1;
    position = 0;
    last_no = 0;
    last_proc_eol = -1000;
    line_open = 1'b0;
    line_proc = 1'b0;
    pk_open = 1'b0;
    for (int b = 0; b < 4; b++) begin
      mixed_i[b].delete();
      mixed_q[b].delete();
    end
  endfunction

  // Internal reset: everything in flight is gone
  function void reset(longint c);
    note($sformatf("reset in cycle %0d", c));
    regs.reset();
    reset_state();
    expected.delete();
  endfunction

  // APB access in its access phase in cycle c
  function void apb(longint c, bit write, bit [11:0] addr, bit [31:0] data, bit [3:0] strb);
    int a = int'({addr[11:2], 2'b00});
    if (!write) begin
      if (a == 'h084 && !regs.access_error(1'b0, addr)) regs.pop();
      return;
    end
    if (regs.access_error(1'b1, addr)) return;
    regs.write(addr, data, strb);
    if (a == 'h008 && strb[0]) begin
      bit was = regs.enable;
      last_activity = c;
      if (data[1]) begin
        string why;
        if (regs.commit(why)) begin
          note($sformatf("commit in cycle %0d: %s", c, regs.pending_cfg.describe()));
          if (idle) apply_commit(c + 1);
        end else begin
          note($sformatf("commit in cycle %0d not taken: %s", c, why));
        end
      end
      regs.enable = data[0];
      if (data[0] && !was) enable_on(c + 1);
      if (!data[0] && was) enable_off(c + 1);
    end
  endfunction

  function void apply_commit(longint at);
    regs.committed   = regs.pending_cfg;
    regs.pending_cfg = null;
    regs.post(EvApply, at);
    applied_commits++;
    note($sformatf("commit applies in cycle %0d", at));
  endfunction

  function void enable_on(longint at);
    note($sformatf("ENABLE set, acting in cycle %0d", at));
    if (running) begin
      stop_at_eol = 1'b0;
      return;
    end
    running = 1'b1;
    need_align = 1'b1;
    regs.post(EvRunning, at, 1);
  endfunction

  function void enable_off(longint at);
    note($sformatf("ENABLE cleared, acting in cycle %0d", at));
    if (!running) return;
    if (line_open && line_proc) stop_at_eol = 1'b1;
    else stop(at);
  endfunction

  function void stop(longint at);
    running = 1'b0;
    stop_at_eol = 1'b0;
    regs.post(EvRunning, at, 0);
    if (pk_open) lose_packet(at, "stopped");
  endfunction

  function void lose_packet(longint at, string why);
    note($sformatf("packet %0d lost (%s) after %0d members", pk_index, why, pk_k + 1));
    pk_open = 1'b0;
    lost_packets++;
    regs.post(EvLostPacket, at);
  endfunction

  // Once per cycle: idle and a commit waiting for it
  function void tick(longint c);
    if (!idle && !running && !(line_open && line_proc) && expected.size() == 0 &&
        c >= last_proc_eol + 64) begin
      idle = 1'b1;
      regs.post(EvIdle, c + 1, 1);
      note($sformatf("idle from cycle %0d", c + 1));
    end
    if (idle && regs.pending && regs.pending_cfg != null) apply_commit(c + 1);
  endfunction

  // Every beat taken at s_axis, in order
  function void input_beat(longint c, bit [63:0] data, bit [7:0] user);
    last_activity = c;
    if (!line_open) begin_line(c);
    if (user[0]) end_line(c, data);
    else data_beat(c, data);
  endfunction

  function void begin_line(longint c);
    line_open = 1'b1;
    beats_in  = 0;
    next_out  = 0;
    line_sat  = 1'b0;
    for (int b = 0; b < 4; b++) begin
      mixed_i[b].delete();
      mixed_q[b].delete();
    end
    line_proc = running && aligned && !discard_to_eol;
    if (!line_proc) return;
    if (need_align) begin
      nbf_flow_cfg f = regs.committed;
      if (regs.check_numbers)
        position = int'((32'(last_no) + 32'd1 - 32'(f.origin)) % 32'd65536) % f.frame_size();
      else position = 0;
      need_align = 1'b0;
      regs.post(EvCurrent, c + 1, position, int'(last_no));
      note($sformatf("aligned at position %0d after line %0d", position, last_no));
    end
    if (position == 0 && regs.pending && regs.pending_cfg != null) apply_commit(c + 1);
    if (idle) begin
      idle = 1'b0;
      regs.post(EvIdle, c + 1, 0);
    end
    line_cfg  = regs.committed;
    line_pos  = position;
    line_flow = position >= line_cfg.iq_lines;
    processed++;
    if (line_flow) begin
      line_packet = (position - line_cfg.iq_lines) / line_cfg.ensemble;
      line_member = (position - line_cfg.iq_lines) % line_cfg.ensemble;
      if (pk_open && pk_index != line_packet) lose_packet(c + 1, "left");
      if (pk_open) begin
        pk_k++;
      end else begin
        pk_open = 1'b1;
        pk_index = line_packet;
        pk_k = 0;
        pk_damaged = line_member != 0;
        pk_invalid = 1'b0;
        pk_up = 0;
        pk_flags = 0;
        pk_depths = MaxDepth + 1;
      end
    end
    if (line_flow) begin
      line_last = line_member == line_cfg.ensemble - 1;
      depth_limit = pk_depths < line_cfg.flow_length ? pk_depths : line_cfg.flow_length;
      depths_sent = 0;
      line_flow_sat = 1'b0;
    end
    note($sformatf(
         "line begins in cycle %0d at position %0d (%s)",
         c,
         position,
         line_flow ? $sformatf(
             "packet %0d member %0d, ensemble %0d", line_packet, line_member, pk_k
         ) : "I/Q"
         ));
  endfunction

  function void data_beat(longint c, bit [63:0] data);
    int n = beats_in;
    beats_in++;
    if (!line_proc || n >= MaxBeats) return;
    for (int b = 0; b < line_cfg.beams; b++) begin
      int mi, mq;
      nbf_flow_dsp::mix(int'($signed(data[16*b+:16])), n, line_cfg.demod, mi, mq);
      mixed_i[b].push_back(mi);
      mixed_q[b].push_back(mq);
    end
    while (next_out * line_cfg.decim + 4 * line_cfg.decim - 1 <= n) begin
      if (line_flow) member_output(next_out, n + 1);
      else emit_iq(next_out, n + 1);
      next_out++;
    end
  endfunction

  // Output m of a flow member: the ensemble entry of its depth, and for the last
  // member the estimates of that depth, as soon as the output is complete
  function void member_output(int m, int length);
    int j = m - line_cfg.flow_start;
    int xi[4];
    int xq[4];
    for (int b = 0; b < line_cfg.beams; b++) decimated(b, m, length, xi[b], xq[b]);
    if (j < 0 || j >= line_cfg.flow_length) return;
    for (int b = 0; b < line_cfg.beams; b++)
    update(b, j, xi[b], xq[b], line_cfg.wall_taps, line_cfg.wall(0), line_cfg.wall(1),
           line_cfg.wall(2));
    if (line_last && j < depth_limit) begin
      emit_depth(j);
      depths_sent++;
    end
  endfunction

  function void emit_depth(int j);
    int w = line_cfg.range_log2();
    int width = line_cfg.range_avg;
    for (int b = 0; b < line_cfg.beams; b++) begin
      longint a0 = 0, a1re = 0, a1im = 0;
      bit sat = 1'b0;
      bit [63:0] beat;
      for (int dj = j - width + 1; dj <= j; dj++) begin
        if (dj < 0) continue;
        a0 += er0[b][dj];
        a1re += er1_re[b][dj];
        a1im += er1_im[b][dj];
        sat |= esat[b][dj];
      end
      beat = nbf_flow_dsp::estimate(a0, a1re, a1im, w, line_cfg.threshold);
      beat[49] = sat;
      line_flow_sat |= sat;
      push(beat, 8'h02, 1'b0);
    end
  endfunction

  // Decimated output m of beam b from the first length mixed samples
  function void decimated(int b, int m, int length, output int i_out, output int q_out);
    bit si, sq;
    i_out = nbf_flow_dsp::decimate(mixed_i[b], length, m, line_cfg, si);
    q_out = nbf_flow_dsp::decimate(mixed_q[b], length, m, line_cfg, sq);
    if (si || sq) line_sat = 1'b1;
  endfunction

  function void push(bit [63:0] data, bit [7:0] user, bit last);
    nbf_flow_out_t o;
    o.data = data;
    o.user = user;
    o.last = last;
    o.line = out_lines;
    expected.push_back(o);
  endfunction

  function void emit_iq(int m, int length);
    int iv[4];
    int qv[4];
    for (int b = 0; b < line_cfg.beams; b++) decimated(b, m, length, iv[b], qv[b]);
    for (int e = 0; e < line_cfg.beams; e += 2) begin
      bit [63:0] w = {32'd0, 16'(qv[e]), 16'(iv[e])};
      if (e + 1 < line_cfg.beams) w[63:32] = {16'(qv[e+1]), 16'(iv[e+1])};
      push(w, 8'h00, 1'b0);
    end
  endfunction

  function void end_line(longint c, bit [63:0] data);
    bit [15:0] number = data[15:0];
    bit [15:0] up = data[47:32];
    bit gap = 1'b0;
    int g = 0;
    input_lines++;
    regs.post(EvInputLine, c + 1);
    if (!aligned) regs.post(EvAligned, c + 1);
    if (line_proc) begin
      int length = beats_in < MaxBeats ? beats_in : MaxBeats;
      int d = line_cfg.decim;
      int outputs = (length + d - 1) / d;
      bit long_line = beats_in > MaxBeats;
      bit [15:0] block;
      if (regs.check_numbers && number != 16'(last_no + 1)) begin
        gap = 1'b1;
        g   = int'(16'(number - last_no - 16'd1));
        gaps++;
        regs.post(EvGap, c + 1);
        note($sformatf("line %0d after %0d: gap of %0d", number, last_no, g));
      end
      if (!line_flow) begin
        int start = expected.size();
        for (int m = next_out; m < outputs; m++) emit_iq(m, length);
        block = {13'd0, line_sat, long_line, gap};
        finish_line(c, 1'b0, number, 16'(((line_cfg.beams + 1) / 2) * outputs), up, block);
        iq_lines++;
      end else begin
        member_end(c, number, up, length, outputs, long_line, gap, g);
      end
      position = (line_pos + 1 + g) % line_cfg.frame_size();
      last_proc_eol = c;
      if (stop_at_eol) stop(c + 1);
    end else begin
      discarded++;
      regs.post(EvDiscarded, c + 1);
      note($sformatf("line %0d discarded", number));
    end
    discard_to_eol = 1'b0;
    aligned = 1'b1;
    last_no = number;
    line_open = 1'b0;
    regs.post(EvCurrent, c + 1, position, int'(number));
  endfunction

  function void finish_line(longint c, bit kind, bit [15:0] number, bit [15:0] count, bit [15:0] up,
                            bit [15:0] block);
    nbf_flow_line_rec_t r;
    r.index = out_lines;
    r.kind = kind;
    r.number = number;
    r.count = count;
    r.up_flags = up;
    r.flags = block;
    r.in_eol = c;
    r.out_eol = -1;
    push({block, up, count, number}, {6'd0, kind, 1'b1}, 1'b1);
    lines.push_back(r);
    out_lines++;
    note($sformatf(
         "%s line %0d: %0d beats, flags %04h %04h", kind ? "flow" : "I/Q", number, count, up, block
         ));
  endfunction

  // A flow member at its end-of-line beat
  function void member_end(longint c, bit [15:0] number, bit [15:0] up, int length, int outputs,
                           bit long_line, bit gap, int g);
    int covered = outputs - line_cfg.flow_start;
    if (covered < 0) covered = 0;
    if (covered > line_cfg.flow_length) covered = line_cfg.flow_length;
    for (int m = next_out; m < outputs; m++) member_output(m, length);

    pk_up |= up;
    if (up & 16'(line_cfg.invalid_mask)) pk_invalid = 1'b1;
    if (gap) begin
      pk_flags[0] = 1'b1;
      pk_damaged  = 1'b1;
    end
    if (long_line) pk_flags[1] = 1'b1;
    if (line_sat) pk_flags[2] = 1'b1;
    if (covered < pk_depths) pk_depths = covered;

    if (line_member == line_cfg.ensemble - 1) begin
      flow_line(c, number);
      pk_open = 1'b0;
    end else if (gap && line_member + 1 + g >= line_cfg.ensemble) begin
      lose_packet(c + 1, "gap");
    end
  endfunction

  function void update(int b, int j, int xi, int xq, int taps, int c0, int c1, int c2);
    int yi, yq;
    longint r0, re, im;
    if (pk_k == 0) begin
      ex1_i[b][j] = 0;
      ex1_q[b][j] = 0;
      ex2_i[b][j] = 0;
      ex2_q[b][j] = 0;
      ey1_i[b][j] = 0;
      ey1_q[b][j] = 0;
      er0[b][j] = 0;
      er1_re[b][j] = 0;
      er1_im[b][j] = 0;
      esat[b][j] = 0;
    end
    yi = c0 * xi + c1 * ex1_i[b][j] + c2 * ex2_i[b][j];
    yq = c0 * xq + c1 * ex1_q[b][j] + c2 * ex2_q[b][j];
    if (pk_k >= taps - 1) begin
      r0 = er0[b][j] + longint'(yi) * yi + longint'(yq) * yq;
      if (r0 > 64'hFF_FFFF_FFFF) begin
        r0 = 64'hFF_FFFF_FFFF;
        esat[b][j] = 1'b1;
      end
      er0[b][j] = r0;
    end
    if (pk_k >= taps) begin
      re = er1_re[b][j] + longint'(yi) * ey1_i[b][j] + longint'(yq) * ey1_q[b][j];
      im = er1_im[b][j] + longint'(yq) * ey1_i[b][j] - longint'(yi) * ey1_q[b][j];
      er1_re[b][j] = clamp40(re, esat[b][j]);
      er1_im[b][j] = clamp40(im, esat[b][j]);
    end
    ex2_i[b][j] = ex1_i[b][j];
    ex2_q[b][j] = ex1_q[b][j];
    ex1_i[b][j] = xi;
    ex1_q[b][j] = xq;
    ey1_i[b][j] = yi;
    ey1_q[b][j] = yq;
  endfunction

  static function longint clamp40(longint v, ref bit sat);
    longint hi = (64'sd1 <<< 39) - 1;
    longint lo = -(64'sd1 <<< 39);
    if (v > hi) begin
      sat = 1'b1;
      return hi;
    end
    if (v < lo) begin
      sat = 1'b1;
      return lo;
    end
    return v;
  endfunction

  function void flow_line(longint c, bit [15:0] number);
    int depths = pk_depths > MaxDepth ? 0 : pk_depths;
    bit [15:0] block = pk_flags;
    if (depths != depths_sent)
      nbf_flow_log::error(
          $sformatf("model: flow line %0d of %0d depths gave %0d", number, depths, depths_sent));
    block[3] = line_flow_sat;
    block[4] = pk_invalid;
    block[5] = depths < line_cfg.flow_length;
    block[6] = pk_damaged;
    finish_line(c, 1'b1, number, 16'(depths * line_cfg.beams), pk_up, block);
    flow_lines++;
  endfunction
endclass
