// Transmit event descriptor with its encoder, and one slot of the plan

class nbf_pair_event;
  int interval;
  bit rx_flag = 1'b1;
  bit invert;
  int hold[$];
  int level[$];
  bit enable[64];
  int delay[64];

  // Damage
  bit bad_crc;
  bit axi_error;
  bit bad_format;

  function int wave_length();
    int total = 0;
    foreach (hold[i]) total += hold[i];
    return total;
  endfunction

  function int largest_delay(int nch);
    int d = 0;
    for (int e = 0; e < nch; e++) if (enable[e] && delay[e] > d) d = delay[e];
    return d;
  endfunction

  function bit trusted();
    return !bad_crc && !axi_error && !bad_format;
  endfunction

  // Pulse, gap, pulse of the other polarity, clamp
  function void random_wave(nbf_rng rng, int nch);
    hold = '{rng.range(1, 8), rng.range(1, 3), rng.range(1, 8), rng.range(1, 4)};
    level = '{1, 0, 2, 3};
    invert = rng.range(0, 1) == 1;
    for (int e = 0; e < 64; e++) begin
      enable[e] = e < nch && rng.chance(85);
      delay[e]  = e < nch ? rng.range(0, 150) : 0;
    end
    enable[rng.range(0, nch-1)] = 1'b1;
  endfunction

  // Delay one enabled element so that the event ends 16 cycles before the next slot, the
  // latest the format rules allow, and return that element
  function int fill_interval(nbf_rng rng, int nch);
    int e;
    do e = rng.range(0, nch - 1); while (!enable[e]);
    delay[e] = interval - FireLatency - 16 - wave_length();
    return e;
  endfunction

  function void encode(nbf_model model, int index, ref bit [63:0] words[$]);
    bit [63:0] w;
    bit [31:0] crc;

    words.delete();
    w = '0;
    w[15:0] = 16'h5854;
    w[31:16] = 16'(index);
    w[37:32] = 6'(hold.size());
    w[38] = invert;
    w[39] = rx_flag;
    // The smallest legal interval is 256, so 200 fails the format rules
    w[63:40] = bad_format ? 24'd200 : 24'(interval);
    words.push_back(w);

    for (int q = 0; q < 4; q++) begin
      w = '0;
      for (int m = 0; m < 8; m++) begin
        int i = 8 * q + m;
        if (i < hold.size()) w[8*m+:8] = {2'(level[i]), 6'(hold[i])};
      end
      words.push_back(w);
    end

    for (int q = 0; q < 16; q++) begin
      w = '0;
      for (int m = 0; m < 4; m++) w[16*m+:16] = {enable[4*q+m], 2'b00, 13'(delay[4*q+m])};
      words.push_back(w);
    end

    crc = model.crc32(words, 21);
    if (bad_crc) crc ^= 32'h0000_0100;
    words.push_back({32'd0, crc});
  endfunction
endclass

// Sync of an external-mode slot
typedef enum byte {
  SyncNone = 0,
  SyncOnTime = 1,
  SyncLate = 2,
  SyncMissing = 3
} nbf_pair_sync_e;

class nbf_pair_slot;
  int segment;
  int frame;
  int index;
  nbf_pair_event ev;
  // Interval from this slot to the next one's due cycle
  int interval;
  bit [7:0] flags;
  bit skipped;
  int length;

  // External mode
  nbf_pair_sync_e sync = SyncNone;
  int sync_delay;
  bit early_sync;

  longint start = -1;
endclass
