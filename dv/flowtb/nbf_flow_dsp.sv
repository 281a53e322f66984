// Mixer, decimator, wall filter sums and estimator arithmetic
class nbf_flow_dsp;
  static int sine[1025];
  static int log_frac[64];
  static int atan_turn[14];
  static int gain_log;
  static bit built;

  // Tables from their defining formulas in double precision
  static function void build();
    real pi = 3.14159265358979323846;
    if (built) return;
    for (int u = 0; u <= 1024; u++)
    sine[u] = int'($floor(32767.0 * $sin(2.0 * pi * u / 4096.0) + 0.5));
    for (int f = 0; f < 64; f++)
    log_frac[f] = int'($floor(256.0 * $ln(1.0 + f / 64.0) / $ln(2.0) + 0.5));
    for (int i = 0; i < 14; i++)
    atan_turn[i] = int'($floor($atan(2.0 ** (-i)) / (2.0 * pi) * 1048576.0 + 0.5));
    gain_log = int'($floor(256.0 * $ln(1.6467602540) / $ln(2.0) + 0.5));
    built = 1'b1;
  endfunction

  // Sine and cosine of input sample i
  static function void sin_cos(int i, int demod, output int s, output int c);
    longint phi = (longint'(i) * longint'(demod)) % (64'd1 << 24);
    int t = int'(((phi + 2048) % (64'd1 << 24)) >> 12);
    int q = t >> 10;
    int r = t % 1024;
    case (q)
      0: begin
        s = sine[r];
        c = sine[1024-r];
      end
      1: begin
        s = sine[1024-r];
        c = -sine[r];
      end
      2: begin
        s = -sine[r];
        c = -sine[1024-r];
      end
      default: begin
        s = -sine[1024-r];
        c = sine[r];
      end
    endcase
  endfunction

  static function void mix(int x, int i, int demod, output int mi, output int mq);
    int s, c;
    longint pi_, pq;
    sin_cos(i, demod, s, c);
    pi_ = longint'(x) * longint'(c);
    pq  = -(longint'(x) * longint'(s));
    mi  = int'((pi_ + 16384) >>> 15);
    mq  = int'((pq + 16384) >>> 15);
  endfunction

  // Output m of one part, from mixed samples v[0 .. length-1]
  static function int decimate(const ref int v[$], int length, int m, nbf_flow_cfg cfg,
                               output bit sat);
    longint acc = 0;
    longint r;
    int top = m * cfg.decim + 4 * cfg.decim - 1;
    for (int k = 0; k < 8 * cfg.decim; k++) begin
      int n = top - k;
      if (n >= 0 && n < length) acc += longint'(cfg.fir(k)) * longint'(v[n]);
    end
    r   = (acc + 16384) >>> 15;
    sat = 1'b0;
    if (r > 32767) begin
      sat = 1'b1;
      r   = 32767;
    end else if (r < -32768) begin
      sat = 1'b1;
      r   = -32768;
    end
    return int'(r);
  endfunction

  static function int msb(longint unsigned v);
    int e = 0;
    for (int b = 0; b < 64; b++) if (v[b]) e = b;
    return e;
  endfunction

  static function int log_fix(longint unsigned v);
    int e, f;
    if (v == 0) return 0;
    e = msb(v);
    if (e >= 6) f = int'((v >> (e - 6)) % 64);
    else f = int'((v << (6 - e)) % 64);
    return 256 * e + log_frac[f];
  endfunction

  // One depth and beam: the beat's low 49 bits without SAT
  static function bit [63:0] estimate(longint a0, longint a1re, longint a1im, int w, int threshold);
    int log_r0, log_r1, e, s;
    longint a, x0, y0, x, y, xn, yn;
    int z;
    bit [15:0] phase;
    bit below;
    log_r0 = log_fix(longint'(a0)) - 256 * w;
    if (log_r0 < 0) log_r0 = 0;
    a = a1re < 0 ? -a1re : a1re;
    if ((a1im < 0 ? -a1im : a1im) > a) a = a1im < 0 ? -a1im : a1im;
    phase  = 0;
    log_r1 = 0;
    if (a != 0) begin
      e = msb(a);
      s = e - 21;
      if (s > 0) begin
        x0 = a1re >>> s;
        y0 = a1im >>> s;
      end else begin
        x0 = a1re <<< (-s);
        y0 = a1im <<< (-s);
      end
      if (x0 < 0) begin
        x = -x0;
        y = -y0;
        z = 1 << 19;
      end else begin
        x = x0;
        y = y0;
        z = 0;
      end
      for (int i = 0; i < 14; i++) begin
        if (y >= 0) begin
          xn = x + (y >>> i);
          yn = y - (x >>> i);
          z  = z + atan_turn[i];
        end else begin
          xn = x - (y >>> i);
          yn = y + (x >>> i);
          z  = z - atan_turn[i];
        end
        x = xn;
        y = yn;
        z = z & 32'hF_FFFF;
      end
      phase  = 16'(((z + 8) & 32'hF_FFFF) >> 4);
      log_r1 = log_fix(longint'(x)) - gain_log + 256 * s - 256 * w;
      if (log_r1 < 0) log_r1 = 0;
    end
    below = log_r0 < threshold;
    return {15'd0, below, 16'(log_r1), 16'(log_r0), phase};
  endfunction
endclass
