// One transmit descriptor as software writes it, with its 22-word encoding
class nbf_tx_desc;
  bit [15:0] tag = 16'h5854;
  bit [15:0] index;
  bit [5:0] steps = 6'd1;
  bit invert;
  bit rx_trig = 1'b1;
  bit [23:0] interval = 24'd256;
  bit [1:0] level[32];
  bit [5:0] hold[32];
  bit enable[64];
  bit [1:0] reserved[64];
  bit [12:0] delay[64];
  bit [31:0] word21_hi;
  bit [31:0] crc_xor;
  bit [63:0] words[22];

  function new();
    foreach (hold[i]) begin
      hold[i]  = 6'd1;
      level[i] = 2'd0;
    end
  endfunction

  function void encode();
    words[0] = {interval, rx_trig, invert, steps, index, tag};
    for (int j = 1; j <= 20; j++) words[j] = '0;
    for (int i = 0; i < 32; i++) words[1+i/8][8*(i%8)+:8] = {level[i], hold[i]};
    for (int e = 0; e < 64; e++) words[5+e/4][16*(e%4)+:16] = {enable[e], reserved[e], delay[e]};
    words[21] = {word21_hi, 32'd0};
    words[21][31:0] = nbf_tx_crc::words(words, 21) ^ crc_xor;
  endfunction

  // Waveform length and drive time over the counted steps
  function int length();
    int w = 0;
    for (int i = 0; i < int'(steps) && i < 32; i++) w += int'(hold[i]);
    return w;
  endfunction

  function int largest_delay(int nch);
    int d = 0;
    for (int e = 0; e < nch; e++) if (enable[e] && int'(delay[e]) > d) d = int'(delay[e]);
    return d;
  endfunction

  // Shortest interval the format rules allow for this waveform and these delays
  function int min_interval(int nch, int t0);
    int need = 4 + largest_delay(nch) + length() + 16;
    if (need < 5 + t0) need = 5 + t0;
    if (need < 256) need = 256;
    return need;
  endfunction

  // Random waveform that passes the dead-time and drive-time rules
  function void random_wave(nbf_tx_rng rng, int nsteps, int max_hold, int dead, int max_on);
    int on = 0;
    int last = 0;
    int gap = 0;
    steps = 6'(nsteps);
    for (int i = 0; i < 32; i++) begin
      bit [1:0] lv;
      int h = rng.range(1, max_hold);
      lv = 2'(rng.range(0, 3));
      if (i >= nsteps) begin
        level[i] = 2'(rng.range(0, 3));
        hold[i]  = 6'(rng.range(0, 63));
        continue;
      end
      if ((lv == 2'd1 || lv == 2'd2) && on + h > max_on) lv = 2'd0;
      if ((lv == 2'd1 && last == 2) || (lv == 2'd2 && last == 1)) begin
        if (gap < dead) lv = 2'd3;
      end
      level[i] = lv;
      hold[i]  = 6'(h);
      if (lv == 2'd1 || lv == 2'd2) begin
        on += h;
        last = int'(lv);
        gap  = 0;
      end else begin
        gap += h;
      end
    end
  endfunction

  // Random element enables and delays, with every slot of the format filled
  function void random_elements(nbf_tx_rng rng, int max_delay, int percent_on = 80);
    for (int e = 0; e < 64; e++) begin
      enable[e] = rng.chance(percent_on);
      delay[e] = 13'(rng.range(0, max_delay));
      reserved[e] = 2'd0;
    end
  endfunction

  function nbf_tx_desc copy();
    nbf_tx_desc d = new();
    d.tag = tag;
    d.index = index;
    d.steps = steps;
    d.invert = invert;
    d.rx_trig = rx_trig;
    d.interval = interval;
    d.level = level;
    d.hold = hold;
    d.enable = enable;
    d.reserved = reserved;
    d.delay = delay;
    d.word21_hi = word21_hi;
    d.crc_xor = crc_xor;
    d.words = words;
    return d;
  endfunction
endclass
