// Element levels of the model: delays, waveforms and abort clamps
class nbf_tx_array_model;
  int nch;
  longint start[64];
  longint stop[64];
  bit [1:0] levels[64][$];
  longint clamp_from[64];
  longint clamp_to[64];

  function new(int nch);
    this.nch = nch;
    reset();
  endfunction

  function void reset();
    for (int e = 0; e < 64; e++) begin
      start[e] = -1;
      stop[e] = -1;
      levels[e].delete();
      clamp_from[e] = -1;
      clamp_to[e] = -2;
    end
  endfunction

  // Step levels of a trusted descriptor, inverted if asked
  static function void expand(nbf_tx_desc_info d, ref bit [1:0] out[$]);
    out.delete();
    for (int i = 0; i < d.steps; i++) begin
      bit [1:0] lv = d.level[i];
      if (d.invert && (lv == 2'd1 || lv == 2'd2)) lv = ~lv;
      repeat (d.hold[i]) out.push_back(lv);
    end
  endfunction

  function void fire(longint s, nbf_tx_desc_info d);
    bit [1:0] wave[$];
    expand(d, wave);
    for (int e = 0; e < nch; e++) begin
      if (d.enable[e]) begin
        start[e] = s + TxFireLatency + d.delay[e];
        stop[e] = start[e] + wave.size() - 1;
        levels[e] = wave;
      end else begin
        start[e] = -1;
        stop[e] = -1;
      end
    end
  endfunction

  // Abort applied from cycle a
  function void abort(longint a, int clamp);
    for (int e = 0; e < nch; e++) begin
      if (!(clamp_from[e] <= a && a <= clamp_to[e])) begin
        if (start[e] >= 0 && start[e] <= a && a <= stop[e]) begin
          clamp_from[e] = a;
          clamp_to[e] = a + clamp - 1;
        end
      end
      start[e] = -1;
      stop[e] = -1;
    end
  endfunction

  function bit [1:0] level(int e, longint c);
    if (clamp_from[e] <= c && c <= clamp_to[e]) return 2'd3;
    if (start[e] >= 0 && start[e] <= c && c <= stop[e]) return levels[e][c-start[e]];
    return 2'd0;
  endfunction

  function bit clamp_pending(longint c);
    for (int e = 0; e < nch; e++) if (clamp_from[e] >= 0 && clamp_to[e] >= c) return 1'b1;
    return 1'b0;
  endfunction

  function bit busy(longint c);
    for (int e = 0; e < nch; e++) begin
      if (clamp_from[e] >= 0 && clamp_to[e] >= c) return 1'b1;
      if (start[e] >= 0 && stop[e] >= c) return 1'b1;
    end
    return 1'b0;
  endfunction
endclass
