// A descriptor as the model reads it from memory, with its outcome
class nbf_tx_desc_info;
  tx_desc_status_e outcome;
  string reason;
  bit [15:0] event_no;
  int steps;
  bit invert;
  bit rx_trig;
  int interval;
  bit [1:0] level[32];
  int hold[32];
  bit enable[64];
  int delay[64];
  int length;
  int drive;
  int largest;
  int span;

  // Outcome of the burst: beats accepted, whether rlast came on beat 22 and
  // nowhere else, and whether any beat had an error response
  static function nbf_tx_desc_info check(const ref bit [63:0] w[22], input int beats,
                                         bit resp_error, tx_frame_t f, int k, int nch);
    nbf_tx_desc_info d = new();
    bit [31:0] crc;
    int last_drive;
    int gap;

    // Fields
    d.event_no = w[0][31:16];
    d.steps = int'(w[0][37:32]);
    d.invert = w[0][38];
    d.rx_trig = w[0][39];
    d.interval = int'(w[0][63:40]);
    for (int i = 0; i < 32; i++) begin
      d.hold[i]  = int'(w[1+i/8][8*(i%8)+:6]);
      d.level[i] = w[1+i/8][8*(i%8)+6+:2];
    end
    for (int e = 0; e < 64; e++) begin
      d.enable[e] = w[5+e/4][16*(e%4)+15];
      d.delay[e]  = int'(w[5+e/4][16*(e%4)+:13]);
    end

    // Outcome, first match
    if (resp_error) begin
      d.outcome = DescAxi;
      d.reason = "error response";
      return d;
    end
    if (beats != 22) begin
      d.outcome = DescFormat;
      d.reason = $sformatf("rlast on beat %0d", beats);
      return d;
    end
    crc = nbf_tx_crc::words(w, 21);
    if (crc != w[21][31:0]) begin
      d.outcome = DescCrc;
      d.reason = $sformatf("CRC 0x%08h, computed 0x%08h", w[21][31:0], crc);
      return d;
    end
    d.outcome = DescFormat;
    if (w[0][15:0] != 16'h5854) begin
      d.reason = "tag";
      return d;
    end
    if (int'(d.event_no) != k) begin
      d.reason = $sformatf("event index %0d in slot of event %0d", d.event_no, k);
      return d;
    end
    if (d.steps == 0 || d.steps > 32) begin
      d.reason = $sformatf("step count %0d", d.steps);
      return d;
    end
    for (int i = 0; i < d.steps; i++) begin
      if (d.hold[i] == 0) begin
        d.reason = $sformatf("step %0d holds 0", i);
        return d;
      end
    end
    for (int e = 0; e < 64; e++) begin
      if (w[5+e/4][16*(e%4)+13+:2] != 0) begin
        d.reason = $sformatf("reserved bits of element %0d", e);
        return d;
      end
    end
    if (w[21][63:32] != 0) begin
      d.reason = "reserved bits of word 21";
      return d;
    end
    if (d.interval < 256) begin
      d.reason = $sformatf("interval %0d", d.interval);
      return d;
    end
    if (f.align && d.interval % 2 == 1) begin
      d.reason = $sformatf("odd interval %0d with ALIGN", d.interval);
      return d;
    end
    d.length = 0;
    d.drive = 0;
    for (int i = 0; i < d.steps; i++) begin
      d.length += d.hold[i];
      if (d.level[i] == 2'd1 || d.level[i] == 2'd2) d.drive += d.hold[i];
    end
    d.largest = 0;
    for (int e = 0; e < nch; e++) if (d.enable[e] && d.delay[e] > d.largest) d.largest = d.delay[e];
    d.span = TxFireLatency + d.largest + d.length;
    if (d.span > d.interval - 16) begin
      d.reason = $sformatf("span %0d in interval %0d", d.span, d.interval);
      return d;
    end
    if (TxFireLatency + int'(f.t0_offset) >= d.interval) begin
      d.reason = $sformatf("T0_OFFSET %0d in interval %0d", f.t0_offset, d.interval);
      return d;
    end
    if (d.drive > int'(f.max_on)) begin
      d.reason = $sformatf("drive time %0d over MAX_ON %0d", d.drive, f.max_on);
      return d;
    end
    last_drive = 0;
    gap = 0;
    for (int i = 0; i < d.steps; i++) begin
      int lv = int'(d.level[i]);
      if (lv == 1 || lv == 2) begin
        if (last_drive != 0 && lv != last_drive && gap < int'(f.dead_time)) begin
          d.reason = $sformatf("dead time %0d before step %0d", gap, i);
          return d;
        end
        last_drive = lv;
        gap = 0;
      end else begin
        gap += d.hold[i];
      end
    end
    d.outcome = DescGood;
    d.reason = "good";
    return d;
  endfunction
endclass
