// Seeded random source (splitmix64), independent of the simulator's generator
class nbf_flow_rng;
  local bit [63:0] state;

  function new(longint unsigned seed);
    state = seed ^ 64'h3C6E_F372_FE94_F82B;
    void'(next());
  endfunction

  function bit [63:0] next();
    bit [63:0] z;
    state += 64'h9E37_79B9_7F4A_7C15;
    z = state;
    z = (z ^ (z >> 30)) * 64'hBF58_476D_1CE4_E5B9;
    z = (z ^ (z >> 27)) * 64'h94D0_49BB_1331_11EB;
    return z ^ (z >> 31);
  endfunction

  function int range(int lo, int hi);
    bit [63:0] span;
    span = 64'(hi - lo) + 64'd1;
    return lo + int'(next() % span);
  endfunction

  function bit chance(int percent);
    return range(0, 99) < percent;
  endfunction

  // One of up to four values, chosen evenly
  function int one_of(int a, int b, int c = 'h7FFF_FFFF, int d = 'h7FFF_FFFF);
    int n = c == 'h7FFF_FFFF ? 2 : (d == 'h7FFF_FFFF ? 3 : 4);
    case (range(
        0, n - 1
    ))
      0: return a;
      1: return b;
      2: return c;
      default: return d;
    endcase
  endfunction
endclass
